module bza_wb_tofp
  import bza_pkg::*;
  import bza_wb_pkg::*;
(
    input logic clk,
    input logic enable,
    input acc_t in_acc,
    input logic [OFFSET_W-1:0] in_offset,
    input logic in_force_zero,
    output fp64_t out_value
);

  localparam int unsigned EXP_SUM_W = ACC_EXP_W + 3;

  // magnitude
  logic s1_zero;
  logic s1_sign;
  logic [ACC_W-1:0] s1_magnitude;
  logic signed [EXP_SUM_W-1:0] s1_exp;

  always_ff @(posedge clk) begin
    if (enable) begin
      s1_zero <= in_force_zero || in_acc.empty || in_acc.value == '0;
      s1_sign <= in_acc.value[ACC_W-1];
      s1_magnitude <= in_acc.value[ACC_W-1] ? ACC_W'(-in_acc.value) : ACC_W'(in_acc.value);
      s1_exp <= EXP_SUM_W'(in_acc.exp) - $signed(
          {5'd0, in_offset}
      ) + EXP_SUM_W'(FP64_BIAS + ACC_W - 1);
    end
  end

  // normalize, rounding decision and biased exponent
  // the low byte is padding
  /* verilator lint_off UNUSEDSIGNAL */
  logic [63:0] normalized;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [5:0] zeros;
  logic [ACC_W-1:0] norm;
  logic round_up;
  // converted values never exceed the fp64 normal range, and those below it become +0
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [EXP_SUM_W-1:0] biased;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb normalized = normalize64({s1_magnitude, 8'h00}, zeros);
  assign norm = normalized[63-:ACC_W];
  assign round_up = norm[2] & (norm[3] | norm[1] | norm[0]);
  assign biased = s1_exp - $signed({{(EXP_SUM_W - 6) {1'b0}}, zeros});

  logic s2_zero;
  logic s2_edge;
  logic s2_sign;
  logic [FP64_FRAC_W:0] s2_sig;
  logic s2_round_up;
  logic [FP64_EXP_W-1:0] s2_exp;

  always_ff @(posedge clk) begin
    if (enable) begin
      s2_zero <= s1_zero || biased < 0;
      s2_edge <= biased == '0;
      s2_sign <= s1_sign;
      s2_sig <= norm[ACC_W-1:3];
      s2_round_up <= round_up;
      s2_exp <= biased[FP64_EXP_W-1:0];
    end
  end

  // round to 53 bits and pack
  logic [FP64_FRAC_W+1:0] rounded;

  assign rounded = {1'b0, s2_sig} + (FP64_FRAC_W + 2)'(s2_round_up);

  always_ff @(posedge clk) begin
    if (enable) begin
      // a biased exponent of 0 is kept only when the rounding carries into 2^-1022
      if (s2_zero || (s2_edge && !rounded[FP64_FRAC_W+1])) begin
        out_value <= '0;
      end else begin
        out_value <= {
          s2_sign,
          s2_exp + FP64_EXP_W'(rounded[FP64_FRAC_W+1]),
          rounded[FP64_FRAC_W+1] ? 52'd0 : rounded[FP64_FRAC_W-1:0]
        };
      end
    end
  end

endmodule
