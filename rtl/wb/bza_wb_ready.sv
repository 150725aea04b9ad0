module bza_wb_ready
  import bza_pkg::*;
  import bza_wb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_JOBS-1:0] job_stopped,

    input logic push_valid,
    input logic [JOB_W-1:0] push_job,
    input logic [QTOK_W-1:0] push_qtok,
    input logic [PART_CNT_W-1:0] push_count,
    input logic [ADDR_W-1:0] push_scratch,
    input logic [ADDR_W-1:0] push_out,

    bza_comb_if.queue comb,

    input logic ack_valid,
    input logic [COMB_ENTRY_W-1:0] ack_entry,
    input logic [BURST_LEN_W-1:0] ack_len,
    input logic drop_valid,
    input logic [COMB_ENTRY_W-1:0] drop_entry,
    input logic [BURST_LEN_W-1:0] drop_len,
    output logic [COMB_ENTRIES-1:0] entry_stopped,
    output logic [JOB_W-1:0] entry_job[COMB_ENTRIES],

    output logic read_error_valid,
    output logic [JOB_W-1:0] read_error_job,
    output logic [ADDR_W-1:0] read_error_addr,
    input logic read_error_ready,

    input logic retire_allowed,
    output logic retire_valid,
    output logic [JOB_W-1:0] retire_job
);

  typedef enum logic [2:0] {
    EN_FREE,
    EN_QUEUED,
    EN_RUNNING,
    EN_ENDED,
    EN_CANCELLED
  } entry_state_e;

  typedef struct packed {
    logic [QTOK_W-1:0]      qtok;
    logic [PART_CNT_W-1:0]  count;
    logic [BEAT_ADDR_W-1:0] scratch;
    logic [BEAT_ADDR_W-1:0] out;
  } params_t;

  // Short and long jobs wait in two lists, doubly linked over the job numbers, so that a
  // long job held back from the last free entry does not hold back the short jobs.
  localparam int unsigned LISTS = 2;
  localparam int unsigned SHORT_LIST = 0;
  localparam int unsigned LONG_LIST = 1;

  logic [NUM_JOBS-1:0] ready;
  logic [NUM_JOBS-1:0] ready_long;
  logic [JOB_W-1:0] next_job[NUM_JOBS];
  logic [JOB_W-1:0] prev_job[NUM_JOBS];
  logic [JOB_W-1:0] head[LISTS];
  logic [JOB_W-1:0] tail[LISTS];
  logic [LISTS-1:0] listed;

  // combine queue entries
  entry_state_e state[COMB_ENTRIES];
  logic [COMB_ENTRIES-1:0] entry_long;
  logic [COMB_ENTRIES-1:0] stop;
  logic [COMB_ENTRIES-1:0] retired;
  logic [PENDING_W-1:0] pending[COMB_ENTRIES];

  // A head of the ready list takes the lowest free entry, and a start list keeps the
  // entries in the order in which they were filled, because entries end in any order.
  localparam int unsigned ORDER_COUNT_W = $clog2(COMB_ENTRIES + 1);

  logic [COMB_ENTRY_W-1:0] alloc_entry;
  logic alloc_found;
  logic alloc_spare;
  logic long_held;
  logic [COMB_ENTRY_W-1:0] start_order[COMB_ENTRIES];
  logic [COMB_ENTRY_W-1:0] order_wr;
  logic [COMB_ENTRY_W-1:0] order_rd;
  logic [ORDER_COUNT_W-1:0] order_count;
  logic [COMB_ENTRY_W-1:0] start_ptr;

  always_comb begin
    alloc_found = 1'b0;
    alloc_spare = 1'b0;
    alloc_entry = '0;
    long_held   = 1'b0;
    for (int e = COMB_ENTRIES - 1; e >= 0; e--) begin
      if (state[e] == EN_FREE) begin
        alloc_spare = alloc_found;
        alloc_found = 1'b1;
        alloc_entry = COMB_ENTRY_W'(e);
      end else if (entry_long[e]) begin
        long_held = 1'b1;
      end
    end
  end

  assign start_ptr = start_order[order_rd];

  assign comb.stop = stop;
  assign entry_stopped = stop;

  // retirements: entries first, then a stopped job of the list
  logic [COMB_ENTRIES-1:0] due;
  logic [COMB_ENTRY_W-1:0] due_entry;
  logic [NUM_JOBS-1:0] stopped_ready;
  logic [NUM_JOBS-1:0] stopped_pick;
  logic [JOB_W-1:0] stopped_job;
  logic entry_fire;
  logic unlink_stopped;

  always_comb begin
    due_entry = '0;
    for (int e = COMB_ENTRIES - 1; e >= 0; e--) begin
      due[e] = (state[e] == EN_ENDED && pending[e] == '0) || (state[e] == EN_CANCELLED && !retired[e]);
      if (due[e]) begin
        due_entry = COMB_ENTRY_W'(e);
      end
    end
  end

  always_comb begin
    stopped_ready = ready & job_stopped;
    stopped_pick  = stopped_ready & ~(stopped_ready - NUM_JOBS'(1));
    stopped_job   = '0;
    for (int j = 0; j < NUM_JOBS; j++) begin
      if (stopped_pick[j]) begin
        stopped_job = stopped_job | JOB_W'(j);
      end
    end
  end

  assign entry_fire = retire_allowed && due != '0;
  assign unlink_stopped = retire_allowed && due == '0 && stopped_ready != '0 && !push_valid;
  assign retire_valid = entry_fire || unlink_stopped;
  assign retire_job = entry_fire ? entry_job[due_entry] : stopped_job;

  // One list change per cycle: append, unlink of a stopped job, or a head to the queue. A
  // long job may not take the last free entry while another entry holds a long job, so an
  // entry is always left for short jobs. The lists take turns when both heads may move.
  logic push_long;
  logic short_can;
  logic long_can;
  logic long_first;
  logic pop;
  logic pop_long;
  logic unlink;
  logic [JOB_W-1:0] target;
  logic target_list;
  logic [JOB_W-1:0] target_prev;
  logic [JOB_W-1:0] target_next;
  logic [JOB_W-1:0] pop_job;

  assign push_long = comb_long(push_qtok, push_count);
  assign short_can = listed[SHORT_LIST] && alloc_found;
  assign long_can = listed[LONG_LIST] && alloc_found && (alloc_spare || !long_held);
  assign pop = (short_can || long_can) && !push_valid && !unlink_stopped;
  assign pop_long = long_can && (!short_can || long_first);
  assign pop_job = head[pop_long];
  assign unlink = pop || unlink_stopped;
  assign target = unlink_stopped ? stopped_job : pop_job;
  assign target_list = unlink_stopped ? ready_long[stopped_job] : pop_long;
  assign target_prev = prev_job[target];
  assign target_next = next_job[target];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      long_first <= 1'b0;
    end else if (pop) begin
      long_first <= !pop_long;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready <= '0;
      ready_long <= '0;
      listed <= '0;
      for (int l = 0; l < LISTS; l++) begin
        head[l] <= '0;
        tail[l] <= '0;
      end
      for (int j = 0; j < NUM_JOBS; j++) begin
        next_job[j] <= '0;
        prev_job[j] <= '0;
      end
    end else if (push_valid) begin
      ready[push_job] <= 1'b1;
      ready_long[push_job] <= push_long;
      tail[push_long] <= push_job;
      listed[push_long] <= 1'b1;
      if (listed[push_long]) begin
        next_job[tail[push_long]] <= push_job;
        prev_job[push_job] <= tail[push_long];
      end else begin
        head[push_long] <= push_job;
      end
    end else if (unlink) begin
      ready[target] <= 1'b0;
      ready_long[target] <= 1'b0;
      if (target == head[target_list]) begin
        head[target_list] <= target_next;
      end else begin
        next_job[target_prev] <= target_next;
      end
      if (target == tail[target_list]) begin
        tail[target_list] <= target_prev;
      end else begin
        prev_job[target_next] <= target_prev;
      end
      if (target == head[target_list] && target == tail[target_list]) begin
        listed[target_list] <= 1'b0;
      end
    end
  end

  // parameters by job, read for the entry at the start pointer
  params_t push_params;
  params_t params;
  logic offer_loaded;
  logic offer_read;

  assign push_params = '{
          qtok: push_qtok,
          count: push_count,
          scratch: push_scratch[ADDR_W-1:6],
          out: push_out[ADDR_W-1:6]
      };

  assign offer_read = order_count != '0 && state[start_ptr] == EN_QUEUED && !offer_loaded;

  bza_ram_1r1w #(
      .DEPTH(NUM_JOBS),
      .WIDTH($bits(params_t))
  ) u_params (
      .clk(clk),
      .wr_en(push_valid),
      .wr_addr(push_job),
      .wr_data(push_params),
      .rd_en(offer_read),
      .rd_addr(entry_job[start_ptr]),
      .rd_data(params)
  );

  // push_scratch and push_out are 64-byte aligned
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_offsets;
  assign unused_offsets = ^{push_scratch[5:0], push_out[5:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  logic start_fire;
  logic skip;

  assign comb.start_valid = rst_n && offer_loaded && order_count != '0 &&
      state[start_ptr] == EN_QUEUED && !stop[start_ptr];
  assign comb.start_entry = start_ptr;
  assign comb.start_job = entry_job[start_ptr];
  assign comb.start_qtok = params.qtok;
  assign comb.start_count = params.count;
  assign comb.start_scratch = {params.scratch, 6'd0};
  assign comb.start_out = {params.out, 6'd0};
  assign start_fire = comb.start_valid && comb.start_ready;
  assign skip = order_count != '0 && state[start_ptr] == EN_CANCELLED && retired[start_ptr];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_loaded <= 1'b0;
      order_wr <= '0;
      order_rd <= '0;
      order_count <= '0;
    end else begin
      if (start_fire || skip) begin
        offer_loaded <= 1'b0;
        order_rd <= order_rd + 1'b1;
      end else if (offer_read) begin
        offer_loaded <= 1'b1;
      end
      if (pop) begin
        order_wr <= order_wr + 1'b1;
      end
      order_count <= order_count + ORDER_COUNT_W'(pop) - ORDER_COUNT_W'(start_fire || skip);
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      start_order[order_wr] <= alloc_entry;
    end
  end

  // entry states
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop <= '0;
      retired <= '0;
      entry_long <= '0;
      for (int e = 0; e < COMB_ENTRIES; e++) begin
        state[e] <= EN_FREE;
        pending[e] <= '0;
        entry_job[e] <= '0;
      end
    end else begin
      for (int e = 0; e < COMB_ENTRIES; e++) begin
        automatic logic [PENDING_W-1:0] beats = pending[e];
        if (pop && alloc_entry == COMB_ENTRY_W'(e)) begin
          state[e] <= EN_QUEUED;
          entry_job[e] <= pop_job;
          entry_long[e] <= pop_long;
          stop[e] <= 1'b0;
          retired[e] <= 1'b0;
        end else begin
          stop[e] <= state[e] != EN_FREE && (stop[e] || job_stopped[entry_job[e]]);
          unique case (state[e])
            EN_QUEUED: begin
              if (start_fire && start_ptr == COMB_ENTRY_W'(e)) begin
                state[e] <= EN_RUNNING;
                beats = output_beats(params.qtok);
              end else if (stop[e]) begin
                state[e] <= EN_CANCELLED;
              end
            end
            EN_RUNNING: begin
              if (comb.end_valid && comb.end_entry == COMB_ENTRY_W'(e)) begin
                state[e] <= EN_ENDED;
              end
            end
            EN_ENDED: begin
              if (entry_fire && due_entry == COMB_ENTRY_W'(e)) begin
                state[e] <= EN_FREE;
              end
            end
            EN_CANCELLED: begin
              if (entry_fire && due_entry == COMB_ENTRY_W'(e)) begin
                retired[e] <= 1'b1;
              end
              if (skip && start_ptr == COMB_ENTRY_W'(e)) begin
                state[e] <= EN_FREE;
              end
            end
            default: begin
            end
          endcase
        end
        if (ack_valid && ack_entry == COMB_ENTRY_W'(e)) begin
          beats = beats - PENDING_W'(ack_len);
        end
        if (drop_valid && drop_entry == COMB_ENTRY_W'(e)) begin
          beats = beats - PENDING_W'(drop_len);
        end
        pending[e] <= beats;
      end
    end
  end

  // read errors of the combiner, by job
  assign read_error_valid = comb.error_valid;
  assign read_error_job   = entry_job[comb.error_entry];
  assign read_error_addr  = comb.error_addr;
  assign comb.error_ready = read_error_ready;

endmodule
