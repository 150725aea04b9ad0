module bza_append_rsv
  import bza_pkg::*;
  import bza_append_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input append_job_t info[BYPASS_JOBS],
    input logic [BYPASS_JOBS-1:0] failed,
    input logic [NUM_JOBS-1:0] job_kill,
    input logic take_valid,
    input logic [SLOT_W-1:0] take_slot,
    input logic [31:0] entry[BYPASS_JOBS][2],
    input logic [BYPASS_JOBS-1:0] entries_done,

    // jobs in order
    input logic head_valid,
    input logic [SLOT_W-1:0] head_slot,
    output logic head_pop,

    bza_rsv_if.append rsv,
    input logic free_valid,
    input logic [TRACK_W-1:0] free_entry,
    input logic release_valid,
    input logic [JOB_W-1:0] release_job,

    // ranges per slot
    output logic [NUM_RANGES-1:0] range_present[BYPASS_JOBS],
    output logic [ADDR_W-1:0] range_first[BYPASS_JOBS][NUM_RANGES],
    output logic [ADDR_W-1:0] range_last[BYPASS_JOBS][NUM_RANGES],
    output logic [TRACK_W-1:0] range_entry[BYPASS_JOBS][NUM_RANGES],
    output logic [ADDR_W-1:0] tail_pair_addr[BYPASS_JOBS],
    output logic [BYPASS_JOBS-1:0] reserved_any,
    output logic range_valid,
    output logic [RANGE_W-1:0] range_index,
    output logic reserved_valid,
    output logic [SLOT_W-1:0] reserved_slot,

    output logic fail_valid,
    output logic [SLOT_W-1:0] fail_slot,
    output append_fail_t fail
);

  localparam int unsigned PAGE_NUM_W = 33;

  typedef enum logic [1:0] {
    RS_IDLE,
    RS_FIRST,
    RS_LAST,
    RS_RESERVE
  } rsv_state_e;

  rsv_state_e state;
  // a few fields of the job are used here
  /* verilator lint_off UNUSEDSIGNAL */
  append_job_t job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RANGE_W-1:0] range;
  logic [NUM_RANGES-1:0] present;

  assign job = info[head_slot];

  for (genvar slot = 0; slot < BYPASS_JOBS; slot++) begin : g_present
    assign range_present[slot] = {
      info[slot].two_pages, info[slot].two_pages, 1'b1, 1'b1, info[slot].has_open
    };
  end

  assign present = range_present[head_slot];

  // entry checks
  logic [PAGE_NUM_W-1:0] top_page[2];
  logic [1:0] entry_bad;

  always_comb begin
    for (int page = 0; page < 2; page++) begin
      top_page[page] = PAGE_NUM_W'(entry[head_slot][page]) + PAGE_NUM_W'({job.kv_heads, 1'b0}) - 1'b1;
      entry_bad[page] = entry[head_slot][page][BT_ENTRY_INVALID_BIT] || entry[head_slot][page][0] ||
          top_page[page] >= PAGE_NUM_W'(job.pool_pages);
    end
    entry_bad[1] = entry_bad[1] && job.two_pages;
  end

  // page numbers and byte ranges
  logic [PAGE_NUM_W-1:0] k_page[2];
  logic [PAGE_NUM_W-1:0] open_page;
  logic [ADDR_W-1:0] first_addr[NUM_RANGES];
  logic [9:0] range_bytes_m1[NUM_RANGES];
  logic [QTOK_W-1:0] count1;

  always_comb begin
    for (int page = 0; page < 2; page++) begin
      k_page[page] = PAGE_NUM_W'(entry[head_slot][page]) + PAGE_NUM_W'({job.kv_head, 1'b0});
    end
    open_page = job.opened0 ? k_page[0] : k_page[1];
    count1 = job.qtok - job.count0;

    first_addr[RANGE_PAIR] = job.scale_base + ADDR_W'({open_page, 2'b0});
    first_addr[RANGE_K0] = job.pool_base + ADDR_W'({k_page[0], job.offset0, 7'b0});
    first_addr[RANGE_V0] = job.pool_base + ADDR_W'({k_page[0] + 1'b1, job.offset0, 7'b0});
    first_addr[RANGE_K1] = job.pool_base + ADDR_W'({k_page[1], 11'b0});
    first_addr[RANGE_V1] = job.pool_base + ADDR_W'({k_page[1] + 1'b1, 11'b0});

    range_bytes_m1[RANGE_PAIR] = 10'd7;
    range_bytes_m1[RANGE_K0] = {job.count0, 7'b0} - 1'b1;
    range_bytes_m1[RANGE_V0] = {job.count0, 7'b0} - 1'b1;
    range_bytes_m1[RANGE_K1] = {count1, 7'b0} - 1'b1;
    range_bytes_m1[RANGE_V1] = {count1, 7'b0} - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (state == RS_FIRST) begin
      range_first[head_slot] <= first_addr;
      tail_pair_addr[head_slot] <= job.scale_base + ADDR_W'({k_page[0], 2'b0});
    end
    if (state == RS_LAST) begin
      for (int index = 0; index < NUM_RANGES; index++) begin
        range_last[head_slot][index] <= range_first[head_slot][index] +
            ADDR_W'(range_bytes_m1[index]);
      end
    end
    if (rsv.valid && rsv.ready) begin
      range_entry[head_slot][range] <= rsv.entry;
    end
  end

  // one range per handshake, never for a killed job
  logic last_range;
  logic go;

  assign go = head_valid && !failed[head_slot] && entries_done[head_slot];
  assign last_range = (present >> (range + 1'b1)) == '0;

  assign rsv.valid = state == RS_RESERVE && head_valid && !failed[head_slot] && !job_kill[job.job];
  assign rsv.job = job.job;
  assign rsv.first = range_first[head_slot][range];
  assign rsv.last = range_last[head_slot][range];

  logic [RANGE_W-1:0] next_range;

  always_comb begin
    next_range = range;
    for (int index = NUM_RANGES - 1; index >= 0; index--) begin
      if (RANGE_W'(index) > range && present[index]) begin
        next_range = RANGE_W'(index);
      end
    end
  end

  logic [RANGE_W-1:0] first_range;

  always_comb begin
    first_range = '0;
    for (int index = NUM_RANGES - 1; index >= 0; index--) begin
      if (present[index]) begin
        first_range = RANGE_W'(index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= RS_IDLE;
      range <= '0;
    end else begin
      case (state)
        RS_IDLE: begin
          if (go && entry_bad == '0) begin
            state <= RS_FIRST;
          end
        end
        RS_FIRST: state <= RS_LAST;
        RS_LAST: begin
          state <= RS_RESERVE;
          range <= first_range;
        end
        default: begin
          if (!head_valid || failed[head_slot]) begin
            state <= RS_IDLE;
          end else if (rsv.valid && rsv.ready) begin
            range <= next_range;
            if (last_range) begin
              state <= RS_IDLE;
            end
          end
        end
      endcase
    end
  end

  assign range_valid = rsv.valid && rsv.ready;
  assign range_index = range;
  assign reserved_valid = rsv.valid && rsv.ready && last_range;
  assign reserved_slot = head_slot;
  assign head_pop = head_valid && (reserved_valid || (failed[head_slot] &&
      (state == RS_IDLE || state == RS_RESERVE)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved_any <= '0;
    end else begin
      if (take_valid) begin
        reserved_any[take_slot] <= 1'b0;
      end
      if (rsv.valid && rsv.ready) begin
        reserved_any[head_slot] <= 1'b1;
      end
    end
  end

  // a bad entry fails the append before any reservation
  assign fail_valid = state == RS_IDLE && go && entry_bad != '0;
  assign fail_slot = head_slot;
  assign fail.report = 1'b1;
  assign fail.status = ST_TABLE_FAULT;
  assign fail.addr = job.table_ptr + ADDR_W'({entry_bad[0] ? job.block0 : job.block1, 2'b0});

  assign rsv.free_valid = free_valid;
  assign rsv.free_entry = free_entry;
  assign rsv.release_valid = release_valid;
  assign rsv.release_job = release_job;

endmodule
