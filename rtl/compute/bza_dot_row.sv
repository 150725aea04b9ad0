module bza_dot_row
  import bza_pkg::*;
  import bza_compute_pkg::*;
(
    input  logic                        clk,
    input  logic        [   BF16_W-1:0] query     [HEAD_DIM],
    input  logic        [KV_MANT_W-1:0] key_mant  [HEAD_DIM],
    input  logic        [ KV_EXP_W-1:0] key_exp   [HEAD_DIM],
    input  logic        [ HEAD_DIM-1:0] key_neg,
    input  logic        [    SIG_W-1:0] factor_sig,
    input  logic signed [    EXP_W-1:0] factor_exp,
    output logic signed [  SCORE_W-1:0] score
);

  localparam int unsigned COUNT_W = $clog2(HEAD_DIM) + 1;
  localparam int unsigned NORM_W = 64;
  localparam int unsigned NORM_PAD = NORM_W - DOT_MAG_W;
  localparam int unsigned ROUND_BIT = DOT_MAG_W - SIG_W - 1;
  localparam int unsigned RS_W = EXP_W + 2;
  localparam int unsigned WIDE_W = 2 * PRODUCT_W;
  localparam int signed SHIFT_LIMIT = 2 ** SHIFT_W - 1;
  localparam logic [SCORE_W-1:0] SCORE_MAX = {1'b0, {(SCORE_W - 1) {1'b1}}};

  // q stage: products, exponent keys, group maxima
  logic [  PROD_W-1:0] prod     [HEAD_DIM];
  logic [   KEY_W-1:0] key      [HEAD_DIM];
  logic [HEAD_DIM-1:0] neg;
  logic [   KEY_W-1:0] group_max[  GROUPS];
  logic [  PROD_W-1:0] prod_q1  [HEAD_DIM];
  logic [   KEY_W-1:0] key_q1   [HEAD_DIM];
  logic [HEAD_DIM-1:0] neg_q1;
  logic [   KEY_W-1:0] group_q1 [  GROUPS];

  // the zero test looks at the operands so that the key does not wait for the multiply
  always_comb begin
    for (int unsigned d = 0; d < HEAD_DIM; d++) begin
      logic [Q_EXP_W-1:0] q_exp;
      logic               dropped;
      q_exp = query[d][BF16_W-2-:Q_EXP_W];
      dropped = q_exp == '0 || key_mant[d] == '0;
      prod[d] = dropped ? '0 : {1'b1, query[d][BF16_W-Q_EXP_W-2:0]} * key_mant[d];
      key[d] = dropped ? '0 : KEY_W'(q_exp) + KEY_W'(key_exp[d]);
      neg[d] = query[d][BF16_W-1] ^ key_neg[d];
    end
  end

  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      logic [KEY_W-1:0] level[GROUP_SIZE];
      for (int unsigned j = 0; j < GROUP_SIZE; j++) level[j] = key[g*GROUP_SIZE+j];
      for (int unsigned span = GROUP_SIZE / 2; span >= 1; span = span / 2) begin
        for (int unsigned j = 0; j < span; j++) begin
          level[j] = (level[2*j] > level[2*j+1]) ? level[2*j] : level[2*j+1];
        end
      end
      group_max[g] = level[0];
    end
  end

  always_ff @(posedge clk) begin
    prod_q1  <= prod;
    key_q1   <= key;
    neg_q1   <= neg;
    group_q1 <= group_max;
  end

  // row maximum and alignment distances
  logic [        KEY_W-1:0] top;
  logic [ALIGN_SHIFT_W-1:0] shift       [HEAD_DIM];
  logic [      COUNT_W-1:0] neg_bits    [       1] [HEAD_DIM];
  logic [      COUNT_W-1:0] neg_sum     [       1];
  logic [      COUNT_W-1:0] neg_carry   [       1];
  logic [       PROD_W-1:0] prod_q2     [HEAD_DIM];
  logic [ALIGN_SHIFT_W-1:0] shift_q2    [HEAD_DIM];
  logic [     HEAD_DIM-1:0] neg_q2;
  logic [      COUNT_W-1:0] neg_count_q2;
  logic [        KEY_W-1:0] top_q2;

  always_comb begin
    logic [KEY_W-1:0] level[GROUPS];
    level = group_q1;
    for (int unsigned span = GROUPS / 2; span >= 1; span = span / 2) begin
      for (int unsigned j = 0; j < span; j++) begin
        level[j] = (level[2*j] > level[2*j+1]) ? level[2*j] : level[2*j+1];
      end
    end
    top = level[0];
    for (int unsigned d = 0; d < HEAD_DIM; d++) begin
      logic [KEY_W-1:0] distance;
      distance = top - key_q1[d];
      shift[d] = (distance >= KEY_W'(ALIGN_W)) ? ALIGN_SHIFT_W'(ALIGN_W)
                                                : distance[ALIGN_SHIFT_W-1:0];
      neg_bits[0][d] = COUNT_W'(neg_q1[d]);
    end
  end

  // each negated term is inverted and its +1 is added once as a count
  bza_csa_tree #(
      .COUNT(HEAD_DIM),
      .WIDTH(COUNT_W),
      .LANES(1)
  ) u_neg_count (
      .operand(neg_bits),
      .sum    (neg_sum),
      .carry  (neg_carry)
  );

  always_ff @(posedge clk) begin
    prod_q2      <= prod_q1;
    shift_q2     <= shift;
    neg_q2       <= neg_q1;
    top_q2       <= top;
    neg_count_q2 <= neg_sum[0] + neg_carry[0];
  end

  // aligned terms into the carry-save tree
  logic [DOT_SUM_W-1:0] operand   [1][HEAD_DIM+1];
  logic [DOT_SUM_W-1:0] tree_sum  [1];
  logic [DOT_SUM_W-1:0] tree_carry[1];
  logic [DOT_SUM_W-1:0] sum_q3    [1];
  logic [DOT_SUM_W-1:0] carry_q3  [1];
  logic [    KEY_W-1:0] top_q3;

  always_comb begin
    for (int unsigned d = 0; d < HEAD_DIM; d++) begin
      logic [ALIGN_W-1:0] aligned;
      aligned = {prod_q2[d], {DOT_GUARD{1'b0}}} >> shift_q2[d];
      operand[0][d] = DOT_SUM_W'(aligned) ^ {DOT_SUM_W{neg_q2[d]}};
    end
    operand[0][HEAD_DIM] = DOT_SUM_W'(neg_count_q2);
  end

  bza_csa_tree #(
      .COUNT(HEAD_DIM + 1),
      .WIDTH(DOT_SUM_W),
      .LANES(1)
  ) u_tree (
      .operand(operand),
      .sum    (tree_sum),
      .carry  (tree_carry)
  );

  always_ff @(posedge clk) begin
    sum_q3   <= tree_sum;
    carry_q3 <= tree_carry;
    top_q3   <= top_q2;
  end

  // carry-propagate add
  logic [DOT_SUM_W-1:0] dot   [1];
  logic [DOT_SUM_W-1:0] dot_q4;
  logic [    KEY_W-1:0] top_q4;

  bza_prefix_add #(
      .WIDTH(DOT_SUM_W),
      .LANES(1)
  ) u_add (
      .a  (sum_q3),
      .b  (carry_q3),
      .sum(dot)
  );

  always_ff @(posedge clk) begin
    dot_q4 <= dot[0];
    top_q4 <= top_q3;
  end

  // magnitude
  logic [DOT_MAG_W-1:0] mag_q5;
  logic                 neg_q5;
  logic                 zero_q5;
  logic [    KEY_W-1:0] top_q5;

  always_ff @(posedge clk) begin
    mag_q5  <= DOT_MAG_W'(dot_q4[DOT_SUM_W-1] ? -dot_q4 : dot_q4);
    neg_q5  <= dot_q4[DOT_SUM_W-1];
    zero_q5 <= dot_q4 == '0;
    top_q5  <= top_q4;
  end

  // normalize by halving steps
  logic [DOT_MAG_W-1:0] norm_q6;
  logic [ DOT_LZ_W-1:0] lead_q6;
  logic                 neg_q6;
  logic                 zero_q6;
  logic [    KEY_W-1:0] top_q6;

  always_ff @(posedge clk) begin
    logic [  NORM_W-1:0] norm;
    logic [DOT_LZ_W-1:0] lead;
    norm = {mag_q5, {NORM_PAD{1'b0}}};
    lead = '0;
    for (int unsigned step = NORM_W / 2; step >= 1; step = step / 2) begin
      if ((norm & ~({NORM_W{1'b1}} >> step)) == '0) begin
        norm = norm << step;
        lead = lead + DOT_LZ_W'(step);
      end
    end
    norm_q6 <= norm[NORM_W-1-:DOT_MAG_W];
    lead_q6 <= lead;
    neg_q6  <= neg_q5;
    zero_q6 <= zero_q5;
    top_q6  <= top_q5;
  end

  // round to 32 significant bits
  logic        [SIG_W-1:0] sig_q7  [1];
  logic signed [EXP_W-1:0] exp_q7;
  logic                    neg_q7;
  logic                    zero_q7;

  always_ff @(posedge clk) begin
    logic [SIG_W-1:0] truncated;
    logic             round_up;
    logic [  SIG_W:0] rounded;
    truncated = norm_q6[DOT_MAG_W-1-:SIG_W];
    round_up  = norm_q6[ROUND_BIT] && (norm_q6[ROUND_BIT-1:0] != '0 || truncated[0]);
    rounded   = {1'b0, truncated} + (SIG_W + 1)'(round_up);
    sig_q7[0] <= rounded[SIG_W] ? {1'b1, {(SIG_W - 1) {1'b0}}} : rounded[SIG_W-1:0];
    exp_q7    <= EXP_W'(top_q6) - EXP_W'(DOT_BIAS + SIG_W - DOT_MAG_W) - EXP_W'(lead_q6)
        + EXP_W'(rounded[SIG_W]);
    neg_q7    <= neg_q6;
    zero_q7   <= zero_q6;
  end

  // score = dot * page factor, in 2^-32 units
  logic [    SIG_W-1:0] factor    [1];
  logic [PRODUCT_W-1:0] zero_wide [1];
  logic [PRODUCT_W-1:0] product   [1];
  logic [  SHIFT_W-1:0] shift_q8;
  logic                 sat_q8;
  logic                 neg_q8;
  logic                 zero_q8;
  logic [PRODUCT_W-1:0] product_q9;
  logic [  SHIFT_W-1:0] shift_q9;
  logic                 sat_q9;
  logic                 neg_q9;
  logic                 zero_q9;

  assign factor[0]    = factor_sig;
  assign zero_wide[0] = '0;

  bza_mul_add #(
      .A_W  (SIG_W),
      .B_W  (SIG_W),
      .OUT_W(PRODUCT_W),
      .LANES(1)
  ) u_scale (
      .clk   (clk),
      .a     (sig_q7),
      .b     (factor),
      .addend(zero_wide),
      .result(product)
  );

  always_ff @(posedge clk) begin
    logic signed [RS_W-1:0] right_shift;
    right_shift = -(RS_W'(exp_q7) + RS_W'(factor_exp) + RS_W'(SCORE_FRAC));
    if (right_shift < 0) shift_q8 <= '0;
    else if (right_shift > RS_W'(SHIFT_LIMIT)) shift_q8 <= '1;
    else shift_q8 <= right_shift[SHIFT_W-1:0];
    sat_q8     <= right_shift < RS_W'(SAT_SHIFT);
    neg_q8     <= neg_q7;
    zero_q8    <= zero_q7;
    product_q9 <= product[0];
    shift_q9   <= shift_q8;
    sat_q9     <= sat_q8;
    neg_q9     <= neg_q8;
    zero_q9    <= zero_q8;
  end

  // shift with round and sticky bits
  logic [SCORE_W-1:0] quot_q10;
  logic               round_q10;
  logic               sticky_q10;
  logic               sat_q10;
  logic               neg_q10;
  logic               zero_q10;

  always_ff @(posedge clk) begin
    logic [WIDE_W-1:0] wide;
    wide = {product_q9, {PRODUCT_W{1'b0}}} >> shift_q9;
    quot_q10   <= wide[PRODUCT_W+:SCORE_W];
    round_q10  <= wide[PRODUCT_W-1];
    sticky_q10 <= wide[PRODUCT_W-2:0] != '0;
    sat_q10    <= sat_q9;
    neg_q10    <= neg_q9;
    zero_q10   <= zero_q9;
  end

  // round, negate and saturate in one add
  always_ff @(posedge clk) begin
    logic               inc;
    logic               over;
    logic [SCORE_W-1:0] signed_quot;
    inc = round_q10 && (sticky_q10 || quot_q10[0]);
    over = sat_q10 || quot_q10[SCORE_W-1] || (quot_q10[SCORE_W-2:0] == '1 && inc);
    signed_quot = (neg_q10 ? ~quot_q10 : quot_q10) + SCORE_W'(neg_q10 ^ inc);
    if (zero_q10) score <= '0;
    else if (over) score <= neg_q10 ? -SCORE_MAX : SCORE_MAX;
    else score <= signed_quot;
  end

endmodule
