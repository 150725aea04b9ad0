module bza_wb_fpadd
  import bza_pkg::*;
  import bza_wb_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    input  logic  in_valid,
    input  fp64_t in_a,
    input  fp64_t in_b,
    output logic  out_valid,
    output fp64_t out_sum
);

  localparam int unsigned MANT_W = FP64_FRAC_W + 1;
  localparam int unsigned EXT_W = MANT_W + 3;

  logic [3:0] valid;

  // swap so that the first operand has the larger magnitude
  logic a_larger;
  fp64_t larger;
  fp64_t smaller;
  logic [FP64_EXP_W-1:0] larger_exp;
  logic [FP64_EXP_W-1:0] smaller_exp;
  logic [FP64_EXP_W-1:0] exp_diff;
  logic [5:0] a_zeros;
  logic [5:0] b_zeros;

  assign a_larger = in_a[62:0] >= in_b[62:0];
  assign larger = a_larger ? in_a : in_b;
  assign smaller = a_larger ? in_b : in_a;
  // a subnormal operand has exponent 1 and no hidden bit
  assign larger_exp = larger[62:52] == '0 ? FP64_EXP_W'(1) : larger[62:52];
  assign smaller_exp = smaller[62:52] == '0 ? FP64_EXP_W'(1) : smaller[62:52];
  assign exp_diff = larger_exp - smaller_exp;

  // trailing zeros of both significands, for the sticky bit of the alignment
  always_comb begin
    void'(normalize64({<<{12'd1, in_a[51:0]}}, a_zeros));
    void'(normalize64({<<{12'd1, in_b[51:0]}}, b_zeros));
  end

  logic [MANT_W-1:0] s1_big_sig;
  logic [MANT_W-1:0] s1_small_sig;
  logic [5:0] s1_small_zeros;
  logic [FP64_EXP_W-1:0] s1_exp;
  logic [5:0] s1_shift;
  logic s1_subtract;
  logic s1_sign;

  always_ff @(posedge clk) begin
    s1_big_sig <= {larger[62:52] != '0, larger[51:0]};
    s1_small_sig <= {smaller[62:52] != '0, smaller[51:0]};
    s1_small_zeros <= a_larger ? b_zeros : a_zeros;
    s1_exp <= larger_exp;
    s1_shift <= exp_diff > FP64_EXP_W'(63) ? 6'd63 : exp_diff[5:0];
    s1_subtract <= larger[63] ^ smaller[63];
    s1_sign <= larger[63];
  end

  // align with guard, round and sticky bits
  logic [EXT_W-1:0] small_shifted;
  logic small_lost;

  assign small_shifted = {s1_small_sig, 3'b000} >> s1_shift;
  assign small_lost = s1_small_sig != '0 && 7'(s1_small_zeros) + 7'd3 < 7'(s1_shift);

  logic [EXT_W-1:0] s2_big;
  logic [EXT_W-1:0] s2_small;
  logic [FP64_EXP_W-1:0] s2_exp;
  logic s2_subtract;
  logic s2_sign;

  always_ff @(posedge clk) begin
    s2_big <= {s1_big_sig, 3'b000};
    s2_small <= {small_shifted[EXT_W-1:1], small_shifted[0] | small_lost};
    s2_exp <= s1_exp;
    s2_subtract <= s1_subtract;
    s2_sign <= s1_sign;
  end

  // add or subtract magnitudes
  logic [EXT_W:0] s3_sum;
  logic [FP64_EXP_W-1:0] s3_exp;
  logic s3_sign;

  always_ff @(posedge clk) begin
    s3_sum  <= s2_subtract ? {1'b0, s2_big} - {1'b0, s2_small} : {1'b0, s2_big} + {1'b0, s2_small};
    s3_exp  <= s2_exp;
    s3_sign <= s2_sign;
  end

  // Normalize. A result below the normal range is shifted only as far as exponent 1
  // and stays subnormal. Such a sum is always exact.
  // the low byte is padding
  /* verilator lint_off UNUSEDSIGNAL */
  logic [63:0] left;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [5:0] left_zeros;
  logic [EXT_W-1:0] limited;
  logic [EXT_W-1:0] norm;
  logic [FP64_EXP_W:0] norm_base;
  logic [5:0] norm_zeros;
  logic subnormal;

  always_comb left = normalize64({s3_sum[EXT_W-1:0], 8'h00}, left_zeros);

  assign limited = s3_sum[EXT_W-1:0] << 6'(s3_exp - 1'b1);

  // the result is subnormal when its top s3_exp bits are clear, decided beside the shifter
  logic [EXT_W-1:0] top_mask;
  logic below_normal;

  assign top_mask = ~({EXT_W{1'b1}} >> s3_exp);
  assign below_normal = (s3_sum[EXT_W-1:0] & top_mask) == '0;

  // the exponent is adjusted in the next stage, beside the rounding increment
  always_comb begin
    subnormal  = 1'b0;
    norm_base  = {1'b0, s3_exp};
    norm_zeros = '0;
    if (s3_sum[EXT_W]) begin
      norm = {s3_sum[EXT_W:2], s3_sum[1] | s3_sum[0]};
      norm_base = {1'b0, s3_exp} + 1'b1;
    end else if (!below_normal) begin
      norm = left[63-:EXT_W];
      norm_zeros = left_zeros;
    end else begin
      norm = limited;
      subnormal = 1'b1;
    end
  end

  logic [EXT_W-1:0] s4_norm;
  logic [FP64_EXP_W:0] s4_base;
  logic [5:0] s4_zeros;
  logic s4_sign;
  logic s4_zero;
  logic s4_subnormal;

  always_ff @(posedge clk) begin
    s4_norm <= norm;
    s4_base <= norm_base;
    s4_zeros <= norm_zeros;
    s4_sign <= s3_sign;
    s4_zero <= s3_sum == '0;
    s4_subnormal <= subnormal;
  end

  // round to nearest even and pack
  logic round_up;
  logic [MANT_W:0] rounded;
  // results stay below the fp64 overflow, the top bit is never set
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FP64_EXP_W:0] final_exp;
  /* verilator lint_on UNUSEDSIGNAL */

  assign round_up  = s4_norm[2] & (s4_norm[3] | s4_norm[1] | s4_norm[0]);
  assign rounded   = {1'b0, s4_norm[EXT_W-1:3]} + (MANT_W + 1)'(round_up);
  assign final_exp = s4_base - (FP64_EXP_W + 1)'(s4_zeros) + (FP64_EXP_W + 1)'(rounded[MANT_W]);

  always_ff @(posedge clk) begin
    if (s4_zero) begin
      out_sum <= '0;
    end else if (s4_subnormal) begin
      out_sum <= {s4_sign, 10'd0, rounded[MANT_W-1:0]};
    end else begin
      out_sum <= {s4_sign, final_exp[FP64_EXP_W-1:0], rounded[MANT_W] ? 52'd0 : rounded[51:0]};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      out_valid <= 1'b0;
    end else begin
      valid <= {valid[2:0], in_valid};
      out_valid <= valid[3];
    end
  end

endmodule
