module bza_softmax
  import bza_pkg::*;
  import bza_compute_pkg::*;
#(
    parameter int unsigned ROWS = MAX_ROWS
) (
    input  logic              clk,
    input  logic              rst_n,
           bza_score_if.sink  score_in,
           bza_prob_if.source prob_out,
    output logic              v_req
);

  // token sideband alongside the rows
  logic   tok_valid_q[1:SOFTMAX_STAGES];
  token_t tok_q      [1:SOFTMAX_STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned s = 1; s <= SOFTMAX_STAGES; s++) tok_valid_q[s] <= 1'b0;
    end else begin
      tok_valid_q[1] <= score_in.valid;
      for (int unsigned s = 2; s <= SOFTMAX_STAGES; s++) tok_valid_q[s] <= tok_valid_q[s-1];
    end
    tok_q[1] <= score_in.tok;
    for (int unsigned s = 2; s <= SOFTMAX_STAGES; s++) tok_q[s] <= tok_q[s-1];
  end

  logic [ROWS-1:0] live;

  assign live = ~score_in.masked;

  bza_softmax_rows #(
      .ROWS(ROWS)
  ) u_rows (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (score_in.valid),
      .in_first   (score_in.tok.first),
      .in_live    (live),
      .in_score   (score_in.score),
      .last_q1    (tok_valid_q[1] && tok_q[1].last),
      .sum_first  (tok_valid_q[SUM_STAGE] && tok_q[SUM_STAGE].first),
      .sum_v_scale(tok_q[SUM_STAGE].v_scale),
      .term_valid (prob_out.term_valid),
      .term_sig   (prob_out.term_sig),
      .term_exp   (prob_out.term_exp),
      .end_state  (prob_out.end_state)
  );

  assign prob_out.valid = tok_valid_q[SOFTMAX_STAGES];
  assign prob_out.tok = tok_q[SOFTMAX_STAGES];

  // v arrives with the prob beat at the pv array
  assign v_req = tok_valid_q[V_REQ_STAGE] && !tok_q[V_REQ_STAGE].kill;

endmodule
