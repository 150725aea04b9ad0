module bza_softmax_chk
  import bza_pkg::*;
  import bza_compute_pkg::*;
#(
    parameter int unsigned ROWS = MAX_ROWS
) (
    input logic            clk,
    input logic            rst_n,
    input logic            score_valid,
    input logic            score_last,
    input logic [ROWS-1:0] score_masked,
    input logic            prob_valid,
    input logic            prob_last,
    input logic            prob_kill,
    input logic [ROWS-1:0] term_valid,
    input logic            v_req
);

  logic [     1:0] ends_in_flight;
  logic [ROWS-1:0] masked_q       [1:SOFTMAX_STAGES];

  always_ff @(posedge clk) begin
    masked_q[1] <= score_valid ? score_masked : '0;
    for (int unsigned s = 2; s <= SOFTMAX_STAGES; s++) masked_q[s] <= masked_q[s-1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ends_in_flight <= '0;
    end else begin
      ends_in_flight <= ends_in_flight + 2'(score_valid && score_last) - 2'(prob_valid && prob_last);
    end
  end

  // exactly one v_req per token that is not a kill token
  a_v_req_before_beat :
  assert property (@(posedge clk) disable iff (!rst_n) prob_valid && !prob_kill |-> $past(
      v_req, V_PULL_LATENCY
  ));

  a_beat_after_v_req :
  assert property (@(posedge clk) disable iff (!rst_n)
                   v_req |-> ##V_PULL_LATENCY prob_valid && !prob_kill);

  // a masked row carries no term to the pv array
  a_masked_no_term :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prob_valid |-> (term_valid & masked_q[SOFTMAX_STAGES]) == '0);

  // the end-state snapshot holds one partition end at a time
  a_one_end_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) ends_in_flight <= 2'd1);

  a_v_req_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(v_req));

endmodule

bind bza_softmax bza_softmax_chk #(
    .ROWS(ROWS)
) u_softmax_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .score_valid (score_in.valid),
    .score_last  (score_in.tok.last),
    .score_masked(score_in.masked),
    .prob_valid  (prob_out.valid),
    .prob_last   (prob_out.tok.last),
    .prob_kill   (prob_out.tok.kill),
    .term_valid  (prob_out.term_valid),
    .v_req       (v_req)
);
