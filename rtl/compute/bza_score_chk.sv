module bza_score_chk
  import bza_pkg::*;
#(
    parameter int unsigned ROWS = MAX_ROWS
) (
    input logic              clk,
    input logic              rst_n,
    input logic              in_valid,
    input logic              in_first,
    input logic              swap_due,
    input logic              shadow_full,
    input logic              wr_valid,
    input logic              commit,
    input logic              score_valid,
    input logic              score_kill,
    input logic [ POS_W-1:0] score_pos,
    input logic [ LEN_W-1:0] score_mask_base,
    input logic [QTOK_W-1:0] score_qtok,
    input logic [  ROWS-1:0] score_masked
);

  logic [ROWS-1:0] expected;

  always_comb begin
    for (int unsigned r = 0; r < ROWS; r++) begin
      int unsigned query_token;
      query_token = r / GROUP_HEADS;
      expected[r] = score_kill || query_token >= 32'(score_qtok)
          || 32'(score_pos) > 32'(score_mask_base) + query_token;
    end
  end

  // loader writes and commits only into a free shadow set
  a_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> !shadow_full);

  a_commit_free :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> !shadow_full);

  // Every row keeps its own copy of these registers. A bind cannot connect a port per row,
  // so the copies are read through the bound module.
  for (genvar r = 0; r < ROWS; r++) begin : g_row_copy
    a_row_copies :
    assert property (@(posedge clk) disable iff (!rst_n)
        {bza_score.g_row[r].u_row.in_valid, bza_score.g_row[r].u_row.swap_due,
         bza_score.g_row[r].u_row.shadow_full} == {in_valid, swap_due, shadow_full})
    else $error("score row %0d copy differs from the original", r);
  end

  // a partition's first token finds its own q set active
  a_first_has_query :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_first |-> !swap_due);

  // rows above 8 qtok, positions past the causal limit and kill tokens are masked
  a_masks :
  assert property (@(posedge clk) disable iff (!rst_n) score_valid |-> score_masked == expected);

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(score_valid));

endmodule

bind bza_score bza_score_chk #(
    .ROWS(ROWS)
) u_score_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_valid       (in_valid),
    .in_first       (in_tok.first),
    .swap_due       (swap_due),
    .shadow_full    (shadow_full),
    .wr_valid       (query.wr_valid),
    .commit         (query.commit),
    .score_valid    (score_out.valid),
    .score_kill     (score_out.tok.kill),
    .score_pos      (score_out.tok.pos),
    .score_mask_base(score_out.tok.mask_base),
    .score_qtok     (score_out.tok.qtok),
    .score_masked   (score_out.masked)
);
