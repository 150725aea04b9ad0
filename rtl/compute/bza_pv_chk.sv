module bza_pv_chk
  import bza_pkg::*;
  import bza_compute_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic prob_valid,
    input logic prob_last,
    input logic drain_load,
    input logic drain_held,
    input logic drain_valid,
    input logic drain_free
);

  // the drain set is never overwritten while it is valid
  a_end_state_free :
  assert property (@(posedge clk) disable iff (!rst_n) prob_valid && prob_last |-> !drain_held);

  a_load_free :
  assert property (@(posedge clk) disable iff (!rst_n) drain_load |-> !drain_held);

  a_free_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) drain_free |-> drain_valid);

  // one end in the pipe at a time, so nothing is loaded between an end and its drain
  a_end_to_load :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prob_valid && prob_last |-> ##(PV_DRAIN_STAGES + 1) drain_valid);

  a_valid_until_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   drain_valid && !drain_free |=> drain_valid);

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(drain_valid));

endmodule

bind bza_pv bza_pv_chk u_pv_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .prob_valid (prob_in.valid),
    .prob_last  (prob_in.tok.last),
    .drain_load (end_q[PV_DRAIN_STAGES]),
    .drain_held (drain_valid_q),
    .drain_valid(drain.valid),
    .drain_free (drain.free)
);
