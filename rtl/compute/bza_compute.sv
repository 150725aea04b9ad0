module bza_compute
  import bza_pkg::*;
#(
    parameter int unsigned ROWS = MAX_ROWS
) (
    input logic clk,
    input logic rst_n,

    bza_kv_if.compute  kv,
    bza_query_if.array query,
    bza_drain_if.array drain
);

  bza_score_if #(.ROWS(ROWS)) score_bus ();
  bza_prob_if #(.ROWS(ROWS)) prob_bus ();

  bza_score #(
      .ROWS(ROWS)
  ) u_score (
      .clk      (clk),
      .rst_n    (rst_n),
      .tok_valid(kv.tok_valid),
      .tok      (kv.tok),
      .k_data   (kv.k_data),
      .query    (query),
      .score_out(score_bus.source)
  );

  bza_softmax #(
      .ROWS(ROWS)
  ) u_softmax (
      .clk     (clk),
      .rst_n   (rst_n),
      .score_in(score_bus.sink),
      .prob_out(prob_bus.source),
      .v_req   (kv.v_req)
  );

  bza_pv #(
      .ROWS(ROWS)
  ) u_pv (
      .clk    (clk),
      .rst_n  (rst_n),
      .v_data (kv.v_data),
      .prob_in(prob_bus.sink),
      .drain  (drain)
  );

endmodule
