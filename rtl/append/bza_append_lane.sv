module bza_append_lane
  import bza_pkg::*;
(
    input logic clk,
    input logic enable,
    input logic [BF16_W-1:0] x,
    input logic [FP32_W-2:0] recip,
    output logic [FP8_W-1:0] y,
    output logic saturated
);

  // decode and multiply
  logic [7:0] x_sig;
  logic signed [10:0] x_exp;
  logic [23:0] r_sig;
  logic signed [10:0] r_exp;

  always_comb begin
    if (x[14:7] == '0) begin
      x_sig = {1'b0, x[6:0]};
      x_exp = -11'sd133;
    end else begin
      x_sig = {1'b1, x[6:0]};
      x_exp = 11'(x[14:7]) - 11'sd134;
    end
    if (recip[30:23] == '0) begin
      r_sig = {1'b0, recip[22:0]};
      r_exp = -11'sd149;
    end else begin
      r_sig = {1'b1, recip[22:0]};
      r_exp = 11'(recip[30:23]) - 11'sd150;
    end
  end

  logic s1_sign;
  logic [31:0] s1_product;
  logic signed [10:0] s1_exp;

  always_ff @(posedge clk) begin
    if (enable) begin
      s1_sign <= x[15];
      s1_product <= 32'(x_sig) * 32'(r_sig);
      s1_exp <= x_exp + r_exp;
    end
  end

  // binade of the product and the E4M3 quantum
  logic [5:0] length;
  logic signed [10:0] binade;
  logic signed [10:0] quantum;

  always_comb begin
    length = '0;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      if (s1_product[bit_index]) begin
        length = 6'(bit_index + 1);
      end
    end
    binade  = 11'(length) - 11'sd1 + s1_exp;
    quantum = (binade - 11'sd3 < -11'sd9) ? -11'sd9 : binade - 11'sd3;
  end

  logic s2_sign;
  logic [31:0] s2_product;
  logic signed [10:0] s2_shift;
  logic signed [10:0] s2_binade;
  logic signed [10:0] s2_quantum;

  always_ff @(posedge clk) begin
    if (enable) begin
      s2_sign <= s1_sign;
      s2_product <= s1_product;
      s2_shift <= quantum - s1_exp + 11'sd3;
      s2_binade <= binade;
      s2_quantum <= quantum;
    end
  end

  // round to the quantum and encode
  logic [5:0] shift;
  // the quotient is below 16, so the upper bits stay clear
  /* verilator lint_off UNUSEDSIGNAL */
  logic [70:0] wide;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [4:0] kept;
  logic guard;
  logic sticky;
  logic [4:0] magnitude;
  logic overflow;
  logic [3:0] exp_field;
  logic [FP8_W-1:0] code;

  always_comb begin
    shift = (s2_shift > 11'sd36) ? 6'd36 : 6'(s2_shift);
    wide = {s2_product, 3'b0, 36'b0} >> shift;
    kept = wide[40:36];
    guard = wide[35];
    sticky = wide[34:0] != '0;
    magnitude = kept + 5'(guard && (sticky || kept[0]));
    overflow = s2_product != '0 &&
        (s2_binade > 11'sd8 || (s2_binade == 11'sd8 && magnitude >= 5'd15));

    if (magnitude[4]) begin
      exp_field = 4'(s2_quantum + 11'sd11);
    end else if (magnitude[3]) begin
      exp_field = 4'(s2_quantum + 11'sd10);
    end else begin
      exp_field = '0;
    end

    if (overflow) begin
      code = {s2_sign, E4M3_MAX_BITS[6:0]};
    end else begin
      code = {s2_sign, exp_field, magnitude[4] ? 3'b0 : magnitude[2:0]};
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      y <= code;
      saturated <= overflow;
    end
  end

endmodule
