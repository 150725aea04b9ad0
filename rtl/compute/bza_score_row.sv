module bza_score_row
  import bza_pkg::*;
  import bza_compute_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        tok_valid,
    input  logic                        tok_last,
    input  logic        [TOKEN_BITS-1:0] k_data,
    input  logic                        wr_select,
    input  logic        [ QUARTER_W-1:0] wr_quarter,
    input  logic        [AXI_DATA_W-1:0] wr_data,
    input  logic                        commit,
    input  logic        [     SIG_W-1:0] factor_sig,
    input  logic signed [     EXP_W-1:0] factor_exp,
    output logic signed [   SCORE_W-1:0] score
);

  // k stream input register
  // The input, swap and factor registers repeat those of bza_score in every row, so
  // that none of them drives more than one row.
  logic                  in_valid;
  logic                  in_last;
  logic [TOKEN_BITS-1:0] in_key;

  always_ff @(posedge clk) begin
    if (!rst_n) in_valid <= 1'b0;
    else in_valid <= tok_valid;
    in_last <= tok_last;
    in_key  <= k_data;
  end

  // active and shadow q sets
  logic [BF16_W-1:0] active_q[HEAD_DIM];
  logic [BF16_W-1:0] shadow_q[HEAD_DIM];
  logic              shadow_full;
  logic              swap_due;
  logic              last_leaves;
  logic              swap;

  assign last_leaves = in_valid && in_last;
  assign swap = (swap_due || last_leaves) && (shadow_full || commit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_full <= 1'b0;
      swap_due    <= 1'b1;
    end else begin
      shadow_full <= (shadow_full || commit) && !swap;
      swap_due    <= (swap_due || last_leaves) && !swap;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned quarter = 0; quarter < QUARTERS; quarter++) begin
      logic hit;
      hit = wr_select && wr_quarter == quarter[QUARTER_W-1:0];
      for (int unsigned j = 0; j < LANES_PER_BEAT; j++) begin
        if (hit) shadow_q[quarter*LANES_PER_BEAT+j] <= wr_data[j*BF16_W+:BF16_W];
        if (swap) begin
          active_q[quarter*LANES_PER_BEAT+j] <=
              hit ? wr_data[j*BF16_W+:BF16_W] : shadow_q[quarter*LANES_PER_BEAT+j];
        end
      end
    end
  end

  // key decode
  logic [KV_MANT_W-1:0] key_mant[HEAD_DIM];
  logic [ KV_EXP_W-1:0] key_exp [HEAD_DIM];
  logic [ HEAD_DIM-1:0] key_neg;

  always_comb begin
    for (int unsigned d = 0; d < HEAD_DIM; d++) begin
      logic [FP8_W-1:0] code;
      code = in_key[d*FP8_W+:FP8_W];
      key_neg[d] = code[FP8_W-1];
      key_mant[d] = e4m3_mant(code[FP8_W-2:0]);
      key_exp[d] = e4m3_exp(code[FP8_W-2-:KV_EXP_W]);
    end
  end

  // page factor, last stage
  logic        [SIG_W-1:0] factor_sig_q;
  logic signed [EXP_W-1:0] factor_exp_q;

  always_ff @(posedge clk) begin
    factor_sig_q <= factor_sig;
    factor_exp_q <= factor_exp;
  end

  bza_dot_row u_dot (
      .clk       (clk),
      .query     (active_q),
      .key_mant  (key_mant),
      .key_exp   (key_exp),
      .key_neg   (key_neg),
      .factor_sig(factor_sig_q),
      .factor_exp(factor_exp_q),
      .score     (score)
  );

endmodule
