module bza_score
  import bza_pkg::*;
  import bza_compute_pkg::*;
#(
    parameter int unsigned ROWS = MAX_ROWS
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    tok_valid,
    input token_t                  tok,
    input logic   [TOKEN_BITS-1:0] k_data,

    bza_query_if.array  query,
    bza_score_if.source score_out
);

  localparam int unsigned FACTOR_PROD_W = SIG_W + SCALE_MANT_W;
  localparam int signed SCALE_BIAS = 150;
  localparam int unsigned QUERY_TOKENS = (ROWS + GROUP_HEADS - 1) / GROUP_HEADS;

  // k stream input register
  logic   in_valid;
  token_t in_tok;

  always_ff @(posedge clk) begin
    if (!rst_n) in_valid <= 1'b0;
    else in_valid <= tok_valid;
    in_tok <= tok;
  end

  // q set swap
  factor_t active_factor;
  factor_t shadow_factor;
  logic    shadow_full;
  logic    swap_due;
  logic    last_leaves;
  logic    swap;

  assign last_leaves = in_valid && in_tok.last;
  assign swap = (swap_due || last_leaves) && (shadow_full || query.commit);
  assign query.shadow_free = !shadow_full;

  // The set is loaded at reset, so the first commit swaps at once. Every row keeps a
  // copy of this state for its own q set.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_full <= 1'b0;
      swap_due    <= 1'b1;
    end else begin
      shadow_full <= (shadow_full || query.commit) && !swap;
      swap_due    <= (swap_due || last_leaves) && !swap;
    end
  end

  // a swap in the cycle of a commit takes that cycle's factor too
  always_ff @(posedge clk) begin
    if (query.commit) shadow_factor <= query.factor;
    if (swap) active_factor <= query.commit ? query.factor : shadow_factor;
  end

  // q stage: masks, one per query token
  logic [QUERY_TOKENS-1:0] token_masked;
  logic [        ROWS-1:0] masked;

  always_comb begin
    for (int unsigned i = 0; i < QUERY_TOKENS; i++) begin
      token_masked[i] = in_tok.kill || QTOK_W'(i) >= in_tok.qtok
          || (LEN_W + 1)'(in_tok.pos) > (LEN_W + 1)'(in_tok.mask_base) + (LEN_W + 1)'(i);
    end
    for (int unsigned r = 0; r < ROWS; r++) masked[r] = token_masked[r/GROUP_HEADS];
  end

  // token sideband alongside the rows
  logic              tok_valid_q[1:SCORE_STAGES];
  token_t            tok_q      [1:SCORE_STAGES];
  logic   [ROWS-1:0] masked_q   [1:SCORE_STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned s = 1; s <= SCORE_STAGES; s++) tok_valid_q[s] <= 1'b0;
    end else begin
      tok_valid_q[1] <= in_valid;
      for (int unsigned s = 2; s <= SCORE_STAGES; s++) tok_valid_q[s] <= tok_valid_q[s-1];
    end
    tok_q[1]    <= in_tok;
    masked_q[1] <= masked;
    for (int unsigned s = 2; s <= SCORE_STAGES; s++) begin
      tok_q[s]    <= tok_q[s-1];
      masked_q[s] <= masked_q[s-1];
    end
  end

  // page factor: pre-scale factor times the k scale
  logic        [        SIG_W-1:0] prescale_q1;
  logic        [ SCALE_MANT_W-1:0] key_scale_q1;
  logic signed [        EXP_W-1:0] base_exp_q1;
  logic signed [        EXP_W-1:0] base_exp_q2;
  logic        [        SIG_W-1:0] prescale_in  [                       1];
  logic        [ SCALE_MANT_W-1:0] key_scale_in [                       1];
  logic        [FACTOR_PROD_W-1:0] factor_zero  [                       1];
  logic        [FACTOR_PROD_W-1:0] factor_out   [                       1];
  logic        [FACTOR_PROD_W-1:0] factor_prod;
  logic        [        SIG_W-1:0] factor_trunc;
  logic                            factor_round;
  logic                            factor_wide;
  logic        [          SIG_W:0] factor_sum;
  logic        [        SIG_W-1:0] factor_sig_q [FACTOR_STAGES:DOT_STAGES-1];
  logic signed [        EXP_W-1:0] factor_exp_q [FACTOR_STAGES:DOT_STAGES-1];

  always_ff @(posedge clk) begin
    prescale_q1  <= active_factor.sig;
    key_scale_q1 <= {1'b1, in_tok.k_scale[SCALE_MANT_W-2:0]};
    base_exp_q1  <= active_factor.exp + EXP_W'(in_tok.k_scale[FP32_W-2-:8]) - EXP_W'(SCALE_BIAS);
    base_exp_q2  <= base_exp_q1;
  end

  assign prescale_in[0]  = prescale_q1;
  assign key_scale_in[0] = key_scale_q1;
  assign factor_zero[0]  = '0;
  assign factor_prod     = factor_out[0];

  bza_mul_add #(
      .A_W  (SIG_W),
      .B_W  (SCALE_MANT_W),
      .OUT_W(FACTOR_PROD_W)
  ) u_factor (
      .clk   (clk),
      .a     (prescale_in),
      .b     (key_scale_in),
      .addend(factor_zero),
      .result(factor_out)
  );

  always_comb begin
    factor_wide = factor_prod[FACTOR_PROD_W-1];
    if (factor_wide) begin
      factor_trunc = factor_prod[FACTOR_PROD_W-1-:SIG_W];
      factor_round = factor_prod[FACTOR_PROD_W-SIG_W-1]
          && (factor_prod[FACTOR_PROD_W-SIG_W-2:0] != '0 || factor_trunc[0]);
    end else begin
      factor_trunc = factor_prod[FACTOR_PROD_W-2-:SIG_W];
      factor_round = factor_prod[FACTOR_PROD_W-SIG_W-2]
          && (factor_prod[FACTOR_PROD_W-SIG_W-3:0] != '0 || factor_trunc[0]);
    end
    factor_sum = {1'b0, factor_trunc} + (SIG_W + 1)'(factor_round);
  end

  always_ff @(posedge clk) begin
    factor_sig_q[FACTOR_STAGES] <= factor_sum[SIG_W] ? {1'b1, {(SIG_W - 1) {1'b0}}}
                                                     : factor_sum[SIG_W-1:0];
    factor_exp_q[FACTOR_STAGES] <= base_exp_q2 + EXP_W'(FACTOR_PROD_W - SIG_W - 1)
        + EXP_W'(factor_wide) + EXP_W'(factor_sum[SIG_W]);
    for (int unsigned s = FACTOR_STAGES + 1; s < DOT_STAGES; s++) begin
      factor_sig_q[s] <= factor_sig_q[s-1];
      factor_exp_q[s] <= factor_exp_q[s-1];
    end
  end

  // score rows
  logic [ROWS-1:0] wr_select;

  always_comb begin
    for (int unsigned r = 0; r < ROWS; r++) begin
      wr_select[r] = query.wr_valid && query.wr_row == r[$clog2(ROWS)-1:0];
    end
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    bza_score_row u_row (
        .clk       (clk),
        .rst_n     (rst_n),
        .tok_valid (tok_valid),
        .tok_last  (tok.last),
        .k_data    (k_data),
        .wr_select (wr_select[r]),
        .wr_quarter(query.wr_quarter),
        .wr_data   (query.wr_data),
        .commit    (query.commit),
        .factor_sig(factor_sig_q[DOT_STAGES-1]),
        .factor_exp(factor_exp_q[DOT_STAGES-1]),
        .score     (score_out.score[r])
    );
  end

  assign score_out.valid  = tok_valid_q[SCORE_STAGES];
  assign score_out.tok    = tok_q[SCORE_STAGES];
  assign score_out.masked = masked_q[SCORE_STAGES];

endmodule
