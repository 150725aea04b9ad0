module bza_softmax_rows
  import bza_pkg::*;
  import bza_compute_pkg::*;
#(
    parameter int unsigned ROWS = MAX_ROWS
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    input  logic                        in_first,
    input  logic        [     ROWS-1:0] in_live,
    input  logic signed [  SCORE_W-1:0] in_score   [ROWS],
    input  logic                        last_q1,
    input  logic                        sum_first,
    input  logic        [   FP32_W-1:0] sum_v_scale,
    output logic        [     ROWS-1:0] term_valid,
    output logic        [    SIG_W-1:0] term_sig   [ROWS],
    output logic signed [ACC_EXP_W-1:0] term_exp   [ROWS],
    output row_state_t                  end_state  [ROWS]
);

  localparam int unsigned WHOLE_W = SCORE_W - SCORE_FRAC;
  localparam int unsigned BELOW_W = REF_MAX_W + 1;
  localparam int signed FLOOR = -int'(PROB_FLOOR);

  // reference maximum: a compare and select
  logic        [      ROWS-1:0] empty_q;
  logic signed [ REF_MAX_W-1:0] max_q   [ROWS];
  logic signed [ REF_MAX_W-1:0] base_q  [ROWS];
  logic signed [ REF_MAX_W-1:0] ceiling [ROWS];
  logic        [      ROWS-1:0] start;
  logic        [      ROWS-1:0] live_q1;
  logic signed [   WHOLE_W-1:0] whole_q1[ROWS];
  logic        [SCORE_FRAC-1:0] frac_q1 [ROWS];

  always_comb begin
    for (int unsigned r = 0; r < ROWS; r++) begin
      logic signed [WHOLE_W-1:0] whole;
      whole = in_score[r][SCORE_W-1-:WHOLE_W];
      ceiling[r] = REF_MAX_W'(whole) + REF_MAX_W'(in_score[r][SCORE_FRAC-1:0] != '0);
      start[r] = in_first || empty_q[r];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) empty_q <= '1;
    else if (in_valid) empty_q <= start & ~in_live;
  end

  always_ff @(posedge clk) begin
    for (int unsigned r = 0; r < ROWS; r++) begin
      if (in_valid && in_live[r]) begin
        if (start[r]) begin
          max_q[r]  <= ceiling[r];
          base_q[r] <= ceiling[r];
        end else if (ceiling[r] > max_q[r]) begin
          max_q[r] <= ceiling[r];
        end
      end
      whole_q1[r] <= in_score[r][SCORE_W-1-:WHOLE_W];
      frac_q1[r]  <= in_score[r][SCORE_FRAC-1:0];
    end
    live_q1 <= in_valid ? in_live : '0;
  end

  // distance below the maximum and exponent offset of the term
  logic        [ROWS-1:0] term_q[2:SUM_STAGE];
  logic signed [KO_W-1:0] ko_q  [2:SUM_STAGE] [ROWS];

  always_ff @(posedge clk) begin
    for (int unsigned r = 0; r < ROWS; r++) begin
      logic signed [BELOW_W-1:0] below;
      below = BELOW_W'(whole_q1[r]) - BELOW_W'(max_q[r]);
      term_q[2][r] <= live_q1[r] && below >= BELOW_W'(FLOOR);
      ko_q[2][r]   <= KO_W'(whole_q1[r]) - KO_W'(base_q[r]);
    end
    for (int unsigned s = 3; s <= SUM_STAGE; s++) begin
      term_q[s] <= term_q[s-1];
      ko_q[s]   <= ko_q[s-1];
    end
  end

  // only one partition end is in flight, because each end waits for a drain credit
  logic        [     ROWS-1:0] snap_empty_q;
  logic signed [REF_MAX_W-1:0] snap_max_q   [ROWS];
  logic        [ OFFSET_W-1:0] snap_offset_q[ROWS];

  always_ff @(posedge clk) begin
    if (last_q1) begin
      snap_empty_q <= empty_q;
      snap_max_q   <= max_q;
      for (int unsigned r = 0; r < ROWS; r++) begin
        snap_offset_q[r] <= OFFSET_W'(max_q[r]) - OFFSET_W'(base_q[r]);
      end
    end
  end

  // p = exp2(s - M), from the fraction alone
  logic [SIG_W-1:0] prob_sig[ROWS];

  bza_exp2 #(
      .LANES(ROWS)
  ) u_exp2 (
      .clk (clk),
      .frac(frac_q1),
      .sig (prob_sig)
  );

  // running sums
  logic signed [ACC_TERM_W-1:0] sum_term[ROWS];
  logic signed [ ACC_EXP_W-1:0] sum_exp [ROWS];
  logic signed [ ACC_EXP_W-1:0] next_exp[ROWS];
  acc_t                         running [ROWS];

  always_comb begin
    for (int unsigned r = 0; r < ROWS; r++) begin
      sum_term[r] = ACC_TERM_W'({prob_sig[r], {SUM_TERM_SHIFT{1'b0}}});
      sum_exp[r]  = ACC_EXP_W'(ko_q[SUM_STAGE][r]) - ACC_EXP_W'(SUM_EXP_BIAS);
      next_exp[r] = ACC_EXP_W'(ko_q[SUM_STAGE-1][r]) - ACC_EXP_W'(SUM_EXP_BIAS);
    end
  end

  bza_acc_lane #(
      .LANES(ROWS)
  ) u_sum (
      .clk      (clk),
      .rst_n    (rst_n),
      .cur_first(sum_first),
      .cur_live (term_q[SUM_STAGE]),
      .cur_term (sum_term),
      .cur_exp  (sum_exp),
      .nxt_exp  (next_exp),
      .acc      (running)
  );

  // p times the v scale, truncated
  logic        [SCALE_MANT_W-1:0] v_mant    [ROWS];
  logic        [PV_PRODUCT_W-1:0] zero_pv   [ROWS];
  logic        [PV_PRODUCT_W-1:0] scaled    [ROWS];
  logic        [        ROWS-1:0] term_hold;
  logic signed [   ACC_EXP_W-1:0] exp_hold  [ROWS];

  always_comb begin
    for (int unsigned r = 0; r < ROWS; r++) begin
      v_mant[r]  = {1'b1, sum_v_scale[SCALE_MANT_W-2:0]};
      zero_pv[r] = '0;
    end
  end

  bza_mul_add #(
      .A_W  (SIG_W),
      .B_W  (SCALE_MANT_W),
      .OUT_W(PV_PRODUCT_W),
      .LANES(ROWS)
  ) u_vscale (
      .clk   (clk),
      .a     (prob_sig),
      .b     (v_mant),
      .addend(zero_pv),
      .result(scaled)
  );

  always_ff @(posedge clk) begin
    term_hold <= term_q[SUM_STAGE];
    for (int unsigned r = 0; r < ROWS; r++) begin
      exp_hold[r] <= ACC_EXP_W'(ko_q[SUM_STAGE][r])
          + ACC_EXP_W'(sum_v_scale[FP32_W-2-:SCALE_EXP_W]) - ACC_EXP_W'(PV_EXP_BIAS + 1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) term_valid <= '0;
    else term_valid <= term_hold;
    for (int unsigned r = 0; r < ROWS; r++) begin
      term_sig[r] <= scaled[r][PV_PRODUCT_W-1] ? scaled[r][PV_PRODUCT_W-1-:SIG_W]
                                               : scaled[r][PV_PRODUCT_W-2-:SIG_W];
      term_exp[r] <= exp_hold[r] + ACC_EXP_W'(scaled[r][PV_PRODUCT_W-1]);
      end_state[r] <= '{
          empty: snap_empty_q[r],
          ref_max: snap_max_q[r],
          offset: snap_offset_q[r],
          sum: running[r]
      };
    end
  end

  logic unused_low;
  always_comb begin
    unused_low = sum_v_scale[FP32_W-1];
    for (int unsigned r = 0; r < ROWS; r++) unused_low ^= scaled[r][0];
  end

endmodule
