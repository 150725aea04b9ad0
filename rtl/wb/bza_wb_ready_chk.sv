module bza_wb_ready_chk
  import bza_pkg::*;
  import bza_wb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    input logic [JOB_W-1:0] push_job,
    input logic [NUM_JOBS-1:0] ready,
    input logic [NUM_JOBS-1:0] ready_long,
    input logic [1:0] listed,
    input logic [JOB_W-1:0] head[2],
    input logic [JOB_W-1:0] tail[2],
    input logic pop,
    input logic pop_long,
    input logic long_can,
    input logic start_valid,
    input logic start_ready,
    input logic [COMB_ENTRY_W-1:0] start_entry,
    input logic [JOB_W-1:0] start_job,
    input logic [QTOK_W-1:0] start_qtok,
    input logic [PART_CNT_W-1:0] start_count,
    input logic [ADDR_W-1:0] start_scratch,
    input logic [ADDR_W-1:0] start_out,
    input logic [COMB_ENTRIES-1:0] stop,
    input logic end_valid,
    input logic [COMB_ENTRY_W-1:0] end_entry,
    input logic error_valid,
    input logic error_ready,
    input logic [COMB_ENTRY_W-1:0] error_entry,
    input logic [ADDR_W-1:0] error_addr,
    input logic [COMB_ENTRIES-1:0] entry_free,
    input logic [COMB_ENTRIES-1:0] entry_queued,
    input logic [COMB_ENTRIES-1:0] entry_running,
    input logic [COMB_ENTRIES-1:0] entry_cancelled,
    input logic [COMB_ENTRIES-1:0] entry_long,
    input logic [COMB_ENTRY_W-1:0] start_order[COMB_ENTRIES],
    input logic [COMB_ENTRY_W-1:0] order_rd,
    input logic [$clog2(COMB_ENTRIES+1)-1:0] order_count,
    input logic ack_valid,
    input logic [PENDING_W-1:0] ack_pending,
    input logic [BURST_LEN_W-1:0] ack_len,
    input logic drop_valid,
    input logic [PENDING_W-1:0] drop_pending,
    input logic [BURST_LEN_W-1:0] drop_len,
    input logic retire_valid,
    input logic [JOB_W-1:0] retire_job
);

  // the ready list holds each job once, and its ends are ready jobs
  a_push_new :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> !ready[push_job])
  else $error("ready list: job appended twice");

  for (genvar l = 0; l < 2; l++) begin : g_list
    logic [NUM_JOBS-1:0] members;

    assign members = ready & (l == 1 ? ready_long : ~ready_long);

    a_listed :
    assert property (@(posedge clk) disable iff (!rst_n) listed[l] == (members != '0))
    else $error("ready list %0d: non-empty flag and ready bits disagree", l);

    a_ends_ready :
    assert property (@(posedge clk) disable iff (!rst_n) listed[l] |->
                     members[head[l]] && members[tail[l]])
    else $error("ready list %0d: head or tail not a member", l);
  end

  a_long_only_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (ready_long & ~ready) == '0)
  else $error("ready list: long bit of a job that is not ready");

  // at most three entries hold long jobs, so one is always free or short
  int unsigned long_entries;

  always_comb begin
    long_entries = 0;
    for (int e = 0; e < COMB_ENTRIES; e++) begin
      if (!entry_free[e] && entry_long[e]) begin
        long_entries++;
      end
    end
  end

  a_long_entries :
  assert property (@(posedge clk) disable iff (!rst_n) long_entries < COMB_ENTRIES)
  else $error("every combine entry holds a long job");

  // a long head that may move is passed over by at most one short job
  logic long_passed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      long_passed <= 1'b0;
    end else if (!long_can || (pop && pop_long)) begin
      long_passed <= 1'b0;
    end else if (pop) begin
      long_passed <= 1'b1;
    end
  end

  a_lists_alternate :
  assert property (@(posedge clk) disable iff (!rst_n) pop && long_can && long_passed |-> pop_long)
  else $error("ready list: long head passed over twice");

  // start handshake holds unless the entry is stopped
  a_start_stable :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid && !start_ready |=>
                   (start_valid && $stable(
      start_entry
  ) && $stable(
      start_job
  ) && $stable(
      start_qtok
  ) && $stable(
      start_count
  ) && $stable(
      start_scratch
  ) && $stable(
      start_out
  )) || stop[$past(
      start_entry
  )])
  else $error("combine start changed before start_ready");

  a_start_queued :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |->
                   entry_queued[start_entry] && !stop[start_entry])
  else $error("combine start offered for an entry that is not queued");

  // the start list holds exactly the entries that are queued or cancelled, each once
  for (genvar e = 0; e < COMB_ENTRIES; e++) begin : g_listed
    int unsigned places;

    always_comb begin
      places = 0;
      for (int i = 0; i < COMB_ENTRIES; i++) begin
        if (i < int'(order_count) &&
            start_order[COMB_ENTRY_W'(int'(order_rd) + i)] == COMB_ENTRY_W'(e)) begin
          places++;
        end
      end
    end

    a_start_list :
    assert property (@(posedge clk) disable iff (!rst_n)
                     places == ((entry_queued[e] || entry_cancelled[e]) ? 1 : 0))
    else $error("combine entry %0d is %0d times in the start list", e, places);
  end

  a_end_running :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> entry_running[end_entry])
  else $error("combine end for an entry that is not running");

  a_error_running :
  assert property (@(posedge clk) disable iff (!rst_n) error_valid |-> entry_running[error_entry])
  else $error("combine read error for an entry that is not running");

  a_error_stable :
  assert property (@(posedge clk) disable iff (!rst_n) error_valid && !error_ready |=>
                   error_valid && $stable(
      error_entry
  ) && $stable(
      error_addr
  ))
  else $error("combine read error changed before error_ready");

  // stop holds until the entry is free
  for (genvar e = 0; e < COMB_ENTRIES; e++) begin : g_entry
    a_stop_held :
    assert property (@(posedge clk) disable iff (!rst_n) stop[e] && !entry_free[e] |=>
                     stop[e] || entry_free[e] || $past(
        entry_free[e]
    ))
    else $error("combine stop fell while its entry was in use");
  end

  a_ack_pending :
  assert property (@(posedge clk) disable iff (!rst_n) ack_valid |->
                   ack_pending >= PENDING_W'(ack_len))
  else $error("combine entry answered beyond its pending beats");

  a_drop_pending :
  assert property (@(posedge clk) disable iff (!rst_n) drop_valid |->
                   drop_pending >= PENDING_W'(drop_len))
  else $error("combine entry dropped beyond its pending beats");

  // exactly one combine retirement for every appended job
  logic [NUM_JOBS-1:0] owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      if (retire_valid) begin
        owed[retire_job] <= 1'b0;
      end
      if (push_valid) begin
        owed[push_job] <= 1'b1;
      end
    end
  end

  a_owed_once :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> !owed[push_job])
  else $error("combine retirement owed twice for one job");

  a_retire_owed :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> owed[retire_job])
  else $error("combine retirement for a job that owes none");

endmodule

bind bza_wb_ready bza_wb_ready_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push_valid(push_valid),
    .push_job(push_job),
    .ready(ready),
    .ready_long(ready_long),
    .listed(listed),
    .head(head),
    .tail(tail),
    .pop(pop),
    .pop_long(pop_long),
    .long_can(long_can),
    .start_valid(comb.start_valid),
    .start_ready(comb.start_ready),
    .start_entry(comb.start_entry),
    .start_job(comb.start_job),
    .start_qtok(comb.start_qtok),
    .start_count(comb.start_count),
    .start_scratch(comb.start_scratch),
    .start_out(comb.start_out),
    .stop(comb.stop),
    .end_valid(comb.end_valid),
    .end_entry(comb.end_entry),
    .error_valid(comb.error_valid),
    .error_ready(comb.error_ready),
    .error_entry(comb.error_entry),
    .error_addr(comb.error_addr),
    .entry_free({
      state[3] == EN_FREE, state[2] == EN_FREE, state[1] == EN_FREE, state[0] == EN_FREE
    }),
    .entry_queued({
      state[3] == EN_QUEUED, state[2] == EN_QUEUED, state[1] == EN_QUEUED, state[0] == EN_QUEUED
    }),
    .entry_running({
      state[3] == EN_RUNNING, state[2] == EN_RUNNING, state[1] == EN_RUNNING, state[0] == EN_RUNNING
    }),
    .entry_cancelled({
      state[3] == EN_CANCELLED,
      state[2] == EN_CANCELLED,
      state[1] == EN_CANCELLED,
      state[0] == EN_CANCELLED
    }),
    .entry_long(entry_long),
    .start_order(start_order),
    .order_rd(order_rd),
    .order_count(order_count),
    .ack_valid(ack_valid),
    .ack_pending(pending[ack_entry]),
    .ack_len(ack_len),
    .drop_valid(drop_valid),
    .drop_pending(pending[drop_entry]),
    .drop_len(drop_len),
    .retire_valid(retire_valid),
    .retire_job(retire_job)
);
