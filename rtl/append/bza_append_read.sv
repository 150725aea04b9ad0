module bza_append_read
  import bza_pkg::*;
  import bza_append_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input append_job_t info[BYPASS_JOBS],
    input logic [BYPASS_JOBS-1:0] failed,
    input logic take_valid,
    input logic [SLOT_W-1:0] take_slot,
    input logic [ADDR_W-1:0] tail_pair_addr[BYPASS_JOBS],

    // table stage
    input logic table_valid,
    input logic [SLOT_W-1:0] table_slot,
    output logic table_pop,

    // source and scale stage
    input logic fetch_valid,
    input logic [SLOT_W-1:0] fetch_slot,
    output logic fetch_pop,
    input logic scale_valid,
    input logic [SLOT_W-1:0] scale_slot,
    output logic scale_pop,
    input logic [BYPASS_JOBS-1:0] scale_blocked,

    bza_rd_if.requester source_rd,
    bza_rd_if.requester scale_rd,

    // source buffer
    output logic src_wr_en,
    output logic [SRC_RAM_ADDR_W-1:0] src_wr_addr,
    output logic [AXI_DATA_W-1:0] src_wr_data,

    // results per slot
    output logic [31:0] entry[BYPASS_JOBS][2],
    output logic [BYPASS_JOBS-1:0] entries_done,
    output logic [BYPASS_JOBS-1:0] source_done,
    output logic [BYPASS_JOBS-1:0] scale_done,
    output logic [FP32_W-1:0] tail_k_scale[BYPASS_JOBS],
    output logic [FP32_W-1:0] tail_v_scale[BYPASS_JOBS],
    output logic [BF16_MAG_W-1:0] amax_k[BYPASS_JOBS],
    output logic [BF16_MAG_W-1:0] amax_v[BYPASS_JOBS],
    output logic [BYPASS_JOBS-1:0] reads_idle,

    // failures
    output logic read_fail_valid,
    output logic [SLOT_W-1:0] read_fail_slot,
    output append_fail_t read_fail,
    output logic value_fail_valid,
    output logic [SLOT_W-1:0] value_fail_slot,
    output append_fail_t value_fail,
    output logic scale_fail_valid,
    output logic [SLOT_W-1:0] scale_fail_slot,
    output append_fail_t scale_fail
);

  localparam int unsigned EXPECT_DEPTH = 16;
  localparam int unsigned PENDING_W = 3;

  typedef enum logic [1:0] {
    KIND_TABLE0,
    KIND_TABLE1,
    KIND_SOURCE
  } kind_e;

  typedef struct packed {
    kind_e kind;
    logic [SLOT_W-1:0] slot;
  } expect_t;

  // table line requests
  // a few fields of the job are used here
  /* verilator lint_off UNUSEDSIGNAL */
  append_job_t table_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic table_sent;
  logic table_req;
  logic [BLOCK_W-1:0] table_block;
  // line address only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ADDR_W-1:0] table_entry_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign table_job = info[table_slot];
  assign table_block = table_sent ? table_job.block1 : table_job.block0;
  assign table_entry_addr = table_job.table_ptr + ADDR_W'({table_block, 2'b0});
  assign table_req = table_valid && !failed[table_slot];

  // source and scale requests
  // a few fields of the job are used here
  /* verilator lint_off UNUSEDSIGNAL */
  append_job_t fetch_job;
  append_job_t scale_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic source_req;
  logic scale_req;

  assign fetch_job = info[fetch_slot];
  assign scale_job = info[scale_slot];
  assign source_req = fetch_valid && !failed[fetch_slot];
  assign scale_req = scale_valid && !failed[scale_slot] && !scale_job.opened0 &&
      !scale_blocked[scale_slot];

  logic expect_full;
  logic scale_expect_full;
  logic source_issue;
  logic table_issue;

  // A presented request stays, with its fields, until the hub takes it. A failure or a newly
  // queued source read only acts on the next request.
  logic source_wait_q;
  logic wait_source_q;
  logic scale_wait_q;
  logic pick_source;
  logic pick_table;

  assign pick_source = source_wait_q ? wait_source_q : source_req;
  assign pick_table  = source_wait_q ? !wait_source_q : !source_req && table_req;

  always_comb begin
    source_rd.req_valid = source_wait_q || ((source_req || table_req) && !expect_full);
    source_rd.req_addr = fetch_job.source_ptr;
    source_rd.req_beats_m1 = 5'({fetch_job.qtok, 3'b0} - 1'b1);
    source_rd.req_job = fetch_job.job;
    if (pick_table) begin
      source_rd.req_addr = {table_entry_addr[ADDR_W-1:6], 6'b0};
      source_rd.req_beats_m1 = '0;
      source_rd.req_job = table_job.job;
    end
  end

  assign source_rd.req_narrow = 1'b0;
  assign source_rd.req_check = 1'b0;
  assign source_issue = pick_source && source_rd.req_valid && source_rd.req_ready;
  assign table_issue = pick_table && source_rd.req_valid && source_rd.req_ready;

  assign scale_rd.req_valid = scale_wait_q || (scale_req && !scale_expect_full);
  assign scale_rd.req_addr = tail_pair_addr[scale_slot];
  assign scale_rd.req_beats_m1 = '0;
  assign scale_rd.req_narrow = 1'b1;
  assign scale_rd.req_job = scale_job.job;
  assign scale_rd.req_check = 1'b1;

  logic scale_issue;

  assign scale_issue = scale_rd.req_valid && scale_rd.req_ready;

  assign table_pop = table_valid && ((failed[table_slot] && !(source_wait_q && !wait_source_q)) ||
      (table_issue && (table_sent || !table_job.two_pages)));
  assign fetch_pop = fetch_valid && ((failed[fetch_slot] && !(source_wait_q && wait_source_q)) ||
      source_issue);
  assign scale_pop = scale_valid && (((failed[scale_slot] || scale_job.opened0) && !scale_wait_q)
      || scale_issue);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      source_wait_q <= 1'b0;
      wait_source_q <= 1'b0;
      scale_wait_q  <= 1'b0;
    end else begin
      source_wait_q <= source_rd.req_valid && !source_rd.req_ready;
      wait_source_q <= pick_source;
      scale_wait_q  <= scale_rd.req_valid && !scale_rd.req_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_sent <= 1'b0;
    end else if (table_pop) begin
      table_sent <= 1'b0;
    end else if (table_issue) begin
      table_sent <= 1'b1;
    end
  end

  // responses expected on the source channel, in request order
  expect_t expect_in;
  expect_t expect_head;
  logic expect_pop;
  logic expect_empty;

  assign expect_in.kind = source_issue ? KIND_SOURCE : (table_sent ? KIND_TABLE1 : KIND_TABLE0);
  assign expect_in.slot = source_issue ? fetch_slot : table_slot;

  bza_fetch_fifo #(
      .WIDTH($bits(expect_t)),
      .DEPTH(EXPECT_DEPTH)
  ) expect_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(source_issue || table_issue),
      .push_data(expect_in),
      .pop(expect_pop),
      .head(expect_head),
      .empty(expect_empty),
      .full(expect_full)
  );

  logic [SLOT_W-1:0] scale_head;
  logic scale_expect_empty;
  logic scale_expect_pop;

  bza_fetch_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(BYPASS_JOBS)
  ) scale_expect_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(scale_issue),
      .push_data(scale_slot),
      .pop(scale_expect_pop),
      .head(scale_head),
      .empty(scale_expect_empty),
      .full(scale_expect_full)
  );

  // source channel responses
  logic [SRC_BEAT_W-1:0] rsp_beat;
  logic rsp_take;
  logic rsp_final;
  // a few fields of the job are used here
  /* verilator lint_off UNUSEDSIGNAL */
  append_job_t rsp_job;
  /* verilator lint_on UNUSEDSIGNAL */

  assign source_rd.rsp_ready = 1'b1;
  assign rsp_take = source_rd.rsp_valid && !expect_empty;
  assign rsp_job = info[expect_head.slot];
  assign rsp_final = expect_head.kind != KIND_SOURCE ||
      rsp_beat == SRC_BEAT_W'({rsp_job.qtok, 3'b0} - 1'b1);
  assign expect_pop = rsp_take && rsp_final;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_beat <= '0;
    end else if (rsp_take) begin
      rsp_beat <= rsp_final ? '0 : rsp_beat + 1'b1;
    end
  end

  // block-table entries
  logic [BLOCK_W-1:0] rsp_block;
  logic [31:0] rsp_entry;

  assign rsp_block = expect_head.kind == KIND_TABLE1 ? rsp_job.block1 : rsp_job.block0;
  assign rsp_entry = source_rd.rsp_data[{rsp_block[3:0], 5'b0}+:32];

  logic [1:0] table_seen[BYPASS_JOBS];

  always_ff @(posedge clk) begin
    if (rsp_take && expect_head.kind != KIND_SOURCE) begin
      entry[expect_head.slot][expect_head.kind==KIND_TABLE1] <= rsp_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < BYPASS_JOBS; slot++) begin
        table_seen[slot] <= '0;
      end
    end else begin
      if (take_valid) begin
        table_seen[take_slot] <= '0;
      end
      if (rsp_take && expect_head.kind == KIND_TABLE0) begin
        table_seen[expect_head.slot][0] <= 1'b1;
      end
      if (rsp_take && expect_head.kind == KIND_TABLE1) begin
        table_seen[expect_head.slot][1] <= 1'b1;
      end
    end
  end

  for (genvar slot = 0; slot < BYPASS_JOBS; slot++) begin : g_entries
    assign entries_done[slot] = table_seen[slot][0] && (table_seen[slot][1] || !info[slot].two_pages);
  end

  // source beats into the buffer
  assign src_wr_en   = rsp_take && expect_head.kind == KIND_SOURCE;
  assign src_wr_addr = {expect_head.slot, rsp_beat};
  assign src_wr_data = source_rd.rsp_data;

  // value checks, two stages behind the buffer write
  logic check_valid;
  logic check_final;
  logic [SLOT_W-1:0] check_slot;
  logic check_open;
  logic check_kv;
  logic [AXI_DATA_W-1:0] check_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
    end else begin
      check_valid <= src_wr_en;
    end
  end

  always_ff @(posedge clk) begin
    if (src_wr_en) begin
      check_final <= rsp_final;
      check_slot <= expect_head.slot;
      check_open <= rsp_job.has_open && rsp_beat[SRC_BEAT_W-1:3] == APPEND_IDX_W'(rsp_job.open_index);
      check_kv <= rsp_beat[2];
      check_data <= source_rd.rsp_data;
    end
  end

  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_LANES = SRC_LANES / GROUPS;

  logic [GROUPS-1:0] group_bad;
  logic [BF16_MAG_W-1:0] group_max[GROUPS];

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_bad[group] = 1'b0;
      group_max[group] = '0;
      for (int lane = group * GROUP_LANES; lane < (group + 1) * GROUP_LANES; lane++) begin
        if (check_data[lane*BF16_W+7+:8] == 8'hFF) begin
          group_bad[group] = 1'b1;
        end
        if (check_data[lane*BF16_W+:BF16_MAG_W] > group_max[group]) begin
          group_max[group] = check_data[lane*BF16_W+:BF16_MAG_W];
        end
      end
    end
  end

  logic max_valid;
  logic max_final;
  logic [SLOT_W-1:0] max_slot;
  logic max_open;
  logic max_kv;
  logic max_bad;
  logic [BF16_MAG_W-1:0] max_group[GROUPS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      max_valid <= 1'b0;
    end else begin
      max_valid <= check_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (check_valid) begin
      max_final <= check_final;
      max_slot <= check_slot;
      max_open <= check_open;
      max_kv <= check_kv;
      max_bad <= group_bad != '0;
      max_group <= group_max;
    end
  end

  logic [BF16_MAG_W-1:0] beat_max;

  always_comb begin
    beat_max = '0;
    for (int group = 0; group < GROUPS; group++) begin
      if (max_group[group] > beat_max) begin
        beat_max = max_group[group];
      end
    end
  end

  // per-slot results
  logic [PENDING_W-1:0] pending[BYPASS_JOBS];
  logic scale_take;
  logic [63:0] scale_pair;
  logic [FP32_W-1:0] scale_k;
  logic [FP32_W-1:0] scale_v;

  assign scale_rd.rsp_ready = 1'b1;
  assign scale_take = scale_rd.rsp_valid && !scale_expect_empty;
  assign scale_expect_pop = scale_take;
  assign scale_pair = scale_rd.rsp_data[{tail_pair_addr[scale_head][5:3], 6'b0}+:64];
  assign scale_k = scale_pair[31:0];
  assign scale_v = scale_pair[63:32];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      source_done <= '0;
      scale_done  <= '0;
      for (int slot = 0; slot < BYPASS_JOBS; slot++) begin
        pending[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < BYPASS_JOBS; slot++) begin
        pending[slot] <= pending[slot]
            + PENDING_W'((source_issue && fetch_slot == SLOT_W'(slot))
                         || (table_issue && table_slot == SLOT_W'(slot)))
            + PENDING_W'(scale_issue && scale_slot == SLOT_W'(slot))
            - PENDING_W'(expect_pop && expect_head.slot == SLOT_W'(slot))
            - PENDING_W'(scale_take && scale_head == SLOT_W'(slot));
      end
      if (take_valid) begin
        source_done[take_slot] <= 1'b0;
        scale_done[take_slot]  <= 1'b0;
      end
      if (max_valid && max_final) begin
        source_done[max_slot] <= 1'b1;
      end
      if (scale_take) begin
        scale_done[scale_head] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_valid) begin
      amax_k[take_slot] <= '0;
      amax_v[take_slot] <= '0;
    end
    if (max_valid && max_open && !max_kv && beat_max > amax_k[max_slot]) begin
      amax_k[max_slot] <= beat_max;
    end
    if (max_valid && max_open && max_kv && beat_max > amax_v[max_slot]) begin
      amax_v[max_slot] <= beat_max;
    end
    if (scale_take) begin
      tail_k_scale[scale_head] <= scale_k;
      tail_v_scale[scale_head] <= scale_v;
    end
  end

  for (genvar slot = 0; slot < BYPASS_JOBS; slot++) begin : g_idle
    assign reads_idle[slot] = pending[slot] == '0;
  end

  // source failures: a read error at its beat, a bad value two stages later
  // 4 KB page of the beat only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ADDR_W-1:0] beat_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ADDR_W-1:0] burst_addr;
  // line address only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ADDR_W-1:0] rsp_entry_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign beat_addr = rsp_job.source_ptr + ADDR_W'({rsp_beat, 6'b0});
  assign burst_addr = (beat_addr[ADDR_W-1:12] == rsp_job.source_ptr[ADDR_W-1:12]) ?
      rsp_job.source_ptr : {beat_addr[ADDR_W-1:12], 12'b0};
  assign rsp_entry_addr = rsp_job.table_ptr + ADDR_W'({rsp_block, 2'b0});

  assign read_fail_valid = rsp_take && source_rd.rsp_err;
  assign read_fail_slot = expect_head.slot;
  assign read_fail.report = 1'b1;
  assign read_fail.status = ST_READ_ERROR;
  assign read_fail.addr = expect_head.kind == KIND_SOURCE ? burst_addr :
      {rsp_entry_addr[ADDR_W-1:6], 6'b0};

  assign value_fail_valid = max_valid && max_bad;
  assign value_fail_slot = max_slot;
  assign value_fail.report = 1'b1;
  assign value_fail.status = ST_SOURCE_INVALID;
  assign value_fail.addr = '0;

  // tail scale checks
  function automatic logic scale_usable(input logic [8:0] sign_exp);
    return !sign_exp[8] && sign_exp[7:0] != '0 && sign_exp[7:0] != '1;
  endfunction

  always_comb begin
    scale_fail_valid = scale_take &&
        (scale_rd.rsp_err || !scale_usable(scale_k[31:23]) || !scale_usable(scale_v[31:23]));
    scale_fail_slot = scale_head;
    scale_fail.report = 1'b1;
    scale_fail.status = scale_rd.rsp_err ? ST_READ_ERROR : ST_SCALE_FAULT;
    scale_fail.addr = tail_pair_addr[scale_head];
    if (!scale_rd.rsp_err && scale_usable(scale_k[31:23])) begin
      scale_fail.addr = tail_pair_addr[scale_head] + ADDR_W'(4);
    end
  end

endmodule
