module bza_job_table_chk
  import bza_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input job_state_e state[NUM_JOBS],
    input logic [NUM_JOBS-1:0] recorded,
    input logic [NUM_JOBS-1:0] kill,
    input logic [NUM_JOBS-1:0] in_use,
    input logic [NUM_JOBS-1:0] pred_valid,
    input logic [NUM_JOBS-1:0] append_wait,
    input logic [NUM_JOBS-1:0] waiting,
    input logic [NUM_JOBS-1:0] dep,
    input logic [NUM_JOBS-1:0] tail_hit,
    input logic [NUM_JOBS-1:0] dep_hit,

    input logic             alloc_valid,
    input logic [JOB_W-1:0] alloc_job,
    input logic             dispatch_valid,
    input logic [JOB_W-1:0] dispatch_job,
    input logic             accept_valid,
    input logic             finish_valid,
    input logic [JOB_W-1:0] finish_job,
    input logic             end_valid,
    input logic [JOB_W-1:0] end_job,
    input logic             record_take,
    input logic [JOB_W-1:0] record_job,
    input logic             free_valid,
    input logic [JOB_W-1:0] free_job,

    input logic [JOB_W:0] order_head,
    input logic [JOB_W:0] order_tail
);

  // an entry is allocated only while free
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !in_use[alloc_job]);

  // each allocation ends once and yields exactly one record
  a_dispatch_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      dispatch_valid |-> state[dispatch_job] == JS_QUEUED);
  a_finish_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      finish_valid |-> state[finish_job] == JS_QUEUED);
  a_end_running :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> state[end_job] == JS_RUNNING);
  a_end_finish_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid && finish_valid |-> end_job != finish_job);
  a_record_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_take |-> state[record_job] == JS_DONE && !recorded[record_job]);
  a_free_recorded :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> recorded[free_job]);

  // the completion order queue never holds more than the table
  a_order_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (order_tail - order_head) <= (JOB_W + 1)'(NUM_JOBS));

  a_kill_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) (kill & ~in_use) == '0);

  // records wait for the append and for earlier records of the sequence
  a_record_unblocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_take |-> !pred_valid[record_job] && !append_wait[record_job] && !waiting[record_job]);
  a_accept_finish_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(accept_valid && finish_valid));
  a_dep_killed :
  assert property (@(posedge clk) disable iff (!rst_n) (dep & ~kill) == '0);
  // A mark sets job_kill and job_dep of its jobs in one cycle, so no unit sees a marked job
  // as killed alone. A job killed earlier gets job_dep by itself.
  logic [NUM_JOBS-1:0] mark_q;
  logic [NUM_JOBS-1:0] freeing;

  assign freeing = free_valid ? NUM_JOBS'(1) << free_job : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_q <= '0;
    end else begin
      mark_q <= dep_hit & ~freeing;
    end
  end

  a_mark_bits :
  assert property (@(posedge clk) disable iff (!rst_n) (mark_q & ~(kill & dep)) == '0);
  a_dep_from_mark :
  assert property (@(posedge clk) disable iff (!rst_n) (dep & ~$past(dep) & ~mark_q) == '0);

  // at most one open tail per sequence, so the link names one job
  a_one_tail :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(tail_hit));
  a_waiting_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      (waiting & recorded) == '0 && (waiting & ~in_use) == '0);

endmodule

bind bza_job_table bza_job_table_chk u_job_table_chk (
    .clk(clk),
    .rst_n(rst_n),
    .state(state),
    .recorded(recorded),
    .kill(kill),
    .in_use(in_use),
    .pred_valid(pred_valid),
    .append_wait(append_wait),
    .waiting(waiting),
    .dep(dep),
    .tail_hit(tail_hit),
    .dep_hit(dep_hit),
    .alloc_valid(alloc_valid),
    .alloc_job(alloc_job),
    .dispatch_valid(dispatch_valid),
    .dispatch_job(dispatch_job),
    .accept_valid(accept_valid),
    .finish_valid(finish_valid),
    .finish_job(finish_job),
    .end_valid(end_valid),
    .end_job(end_job),
    .record_take(record_take),
    .record_job(record_job),
    .free_valid(free_valid),
    .free_job(free_job),
    .order_head(order_head),
    .order_tail(order_tail)
);
