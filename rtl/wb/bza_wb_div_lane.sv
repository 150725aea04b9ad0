module bza_wb_div_lane
  import bza_pkg::*;
  import bza_wb_pkg::*;
(
    input logic clk,
    input logic enable,
    input fp64_t in_acc,
    input logic [FP64_FRAC_W:0] in_sum_sig,
    input logic [FP64_EXP_W-1:0] in_sum_exp,
    input logic [20:0] recip,
    input logic [FP64_FRAC_W:0] late_sum_sig,
    output logic [BF16_W-1:0] out_bf16
);

  localparam int unsigned MANT_W = FP64_FRAC_W + 1;
  localparam int unsigned NUM_W = MANT_W + 1;
  localparam int unsigned CMP_W = MANT_W + 10;
  localparam int unsigned SHIFT_ZERO = 9;

  typedef struct packed {
    logic sign;
    logic zero;
    logic [NUM_W-1:0] numerator;
    logic signed [QUOTIENT_EXP_W-1:0] exp;
    logic [3:0] shift;
  } operand_t;

  // scale the accumulator so that numerator / sum lies in [1, 2)
  function automatic logic [3:0] grid_shift(input logic signed [QUOTIENT_EXP_W-1:0] exp);
    if (exp >= -13'sd126) begin
      return 4'd0;
    end else if (exp < -13'sd134) begin
      return 4'(SHIFT_ZERO);
    end else begin
      return 4'(-13'sd126 - exp);
    end
  endfunction

  logic [MANT_W-1:0] acc_sig;
  logic acc_ge;
  logic signed [QUOTIENT_EXP_W-1:0] exp_high;
  logic signed [QUOTIENT_EXP_W-1:0] exp_low;
  operand_t first;

  assign acc_sig  = {1'b1, in_acc[51:0]};
  assign acc_ge   = acc_sig >= in_sum_sig;
  assign exp_high = $signed({2'b00, in_acc[62:52]}) - $signed({2'b00, in_sum_exp});
  assign exp_low  = exp_high - 13'sd1;

  always_comb begin
    first.sign = in_acc[63];
    first.zero = in_acc[62:0] == '0;
    first.numerator = acc_ge ? {1'b0, acc_sig} : {acc_sig, 1'b0};
    first.exp = acc_ge ? exp_high : exp_low;
    first.shift = acc_ge ? grid_shift(exp_high) : grid_shift(exp_low);
    // a subnormal accumulator over a sum of at least 1/2 rounds to a signed zero
    if (in_acc[62:52] == '0) begin
      first.shift = 4'(SHIFT_ZERO);
    end
  end

  operand_t s1;
  operand_t s2;
  operand_t s3;

  always_ff @(posedge clk) begin
    if (enable) begin
      s1 <= first;
      s2 <= s1;
      s3 <= s2;
    end
  end

  // estimate 2^7 * numerator / sum
  // only the integer part of the estimate is kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic [40:0] estimate;
  /* verilator lint_on UNUSEDSIGNAL */

  assign estimate = s3.numerator[NUM_W-1-:20] * recip;

  operand_t s4;
  logic [8:0] s4_estimate;

  always_ff @(posedge clk) begin
    if (enable) begin
      s4 <= s3;
      s4_estimate <= estimate[39:31];
    end
  end

  // The estimate is within half a unit of the BF16 grid, so the midpoint above the
  // truncated candidate decides the rounding. Comparing it times the sum with the
  // accumulator exactly gives the correctly rounded quotient, ties included.
  logic [8:0] candidate;
  logic [CMP_W-1:0] scaled_numerator;

  assign candidate = s4.shift >= 4'(SHIFT_ZERO) ? 9'd0 : s4_estimate >> s4.shift;
  assign scaled_numerator = CMP_W'({s4.numerator, 8'h00}) >> s4.shift;

  logic s5_sign;
  logic s5_zero;
  logic signed [QUOTIENT_EXP_W-1:0] s5_exp;
  logic [3:0] s5_shift;
  logic [8:0] s5_candidate;
  logic [CMP_W-1:0] s5_numerator;

  always_ff @(posedge clk) begin
    if (enable) begin
      s5_sign <= s4.sign;
      s5_zero <= s4.zero;
      s5_exp <= s4.exp;
      s5_shift <= s4.shift;
      s5_candidate <= candidate;
      s5_numerator <= scaled_numerator;
    end
  end

  // midpoint times sum
  logic [CMP_W:0] midpoint;

  assign midpoint = {s5_candidate, 1'b1} * late_sum_sig;

  // both roundings of the candidate, packed ahead of the comparison
  function automatic logic [14:0] pack(input logic signed [QUOTIENT_EXP_W-1:0] exp,
                                       input logic [3:0] shift, input logic [9:0] steps);
    logic signed [QUOTIENT_EXP_W+7:0] packed_magnitude;
    packed_magnitude = (((QUOTIENT_EXP_W + 8)'(exp) + 21'sd126) <<< 7) + $signed({11'd0, steps});
    if (shift >= 4'(SHIFT_ZERO)) begin
      return '0;
    end else if (shift != '0) begin
      return 15'(steps);
    end else if (exp > 13'sd127 || packed_magnitude >= 21'sh7F80) begin
      return 15'h7F80;
    end else begin
      return packed_magnitude[14:0];
    end
  endfunction

  logic s6_sign;
  logic s6_zero;
  logic s6_odd;
  logic [14:0] s6_down;
  logic [14:0] s6_up;
  logic [CMP_W-1:0] s6_numerator;
  logic [CMP_W:0] s6_midpoint;

  always_ff @(posedge clk) begin
    if (enable) begin
      s6_sign <= s5_sign;
      s6_zero <= s5_zero;
      s6_odd <= s5_candidate[0];
      s6_down <= pack(s5_exp, s5_shift, {1'b0, s5_candidate});
      s6_up <= pack(s5_exp, s5_shift, {1'b0, s5_candidate} + 10'd1);
      s6_numerator <= s5_numerator;
      s6_midpoint <= midpoint;
    end
  end

  // round and pack
  logic above;
  logic tie;
  logic [14:0] magnitude;

  assign above = {1'b0, s6_numerator} > s6_midpoint;
  assign tie = {1'b0, s6_numerator} == s6_midpoint;
  assign magnitude = above || (tie && s6_odd) ? s6_up : s6_down;
  assign out_bf16 = s6_zero ? 16'h0000 : {s6_sign, magnitude};

endmodule
