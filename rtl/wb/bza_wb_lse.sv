module bza_wb_lse
  import bza_pkg::*;
  import bza_wb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic in_valid,
    input quarter_t in_meta,
    input logic [50:0] in_product,
    input logic [49:0] in_log,
    input logic signed [REF_MAX_W:0] in_exp_sum,
    output logic out_valid,
    output quarter_t out_meta,
    output logic [FP32_W-1:0] out_word
);

  localparam logic [48:0] THIRD = 49'h1555555555555;
  localparam logic [50:0] LOG2E = 51'h5C551D94AE0C0;
  localparam logic [49:0] LN2 = 50'h2C5C85FDF473E;
  localparam int unsigned STAGES = 19;
  localparam int unsigned WIDE_W = 98;

  // Products are formed on magnitudes. A shift of a negative product rounds toward
  // minus infinity, so its magnitude is rounded up.
  function automatic logic [47:0] shift_magnitude(input logic negative,
                                                  input logic [WIDE_W-1:0] value);
    return 48'(value >> 50) + 48'(negative && value[49:0] != '0);
  endfunction

  // signed floor of (-1)^negative * value / 2^50
  function automatic logic signed [47:0] shift_signed(input logic negative,
                                                      input logic [WIDE_W-1:0] value);
    logic [47:0] whole;
    whole = 48'(value >> 50);
    return negative ? $signed(~whole + 48'(value[49:0] == '0)) : $signed(whole);
  endfunction

  // stage valid bits and tags
  logic [STAGES-1:0] valid;
  quarter_t meta[STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else if (enable) begin
      valid <= {valid[STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      meta[0] <= in_meta;
      for (int stage = 1; stage < STAGES; stage++) begin
        meta[stage] <= meta[stage-1];
      end
    end
  end

  // values carried to the sum stages
  logic signed [51:0] u[9];
  logic [35:0] u2[7];
  logic [49:0] table_log[14];
  logic signed [REF_MAX_W:0] exp_sum[14];

  always_ff @(posedge clk) begin
    if (enable) begin
      table_log[0] <= in_log;
      exp_sum[0]   <= in_exp_sum;
      for (int stage = 1; stage < 14; stage++) begin
        table_log[stage] <= table_log[stage-1];
        exp_sum[stage]   <= exp_sum[stage-1];
      end
      for (int stage = 1; stage < 9; stage++) begin
        u[stage] <= u[stage-1];
      end
      for (int stage = 1; stage < 7; stage++) begin
        u2[stage] <= u2[stage-1];
      end
    end
  end

  // 1: u
  logic [42:0] u_abs;
  logic u_negative;
  logic u_negative_q[5];

  always_ff @(posedge clk) begin
    if (enable) begin
      u[0] <= $signed({1'b0, in_product}) - 52'sh4_0000_0000_0000;
      u_negative <= in_product < 51'h4_0000_0000_0000;
      u_abs <= in_product < 51'h4_0000_0000_0000 ? 43'(51'h4_0000_0000_0000 - in_product) :
          43'(in_product - 51'h4_0000_0000_0000);
    end
  end

  // 2, 3: u^2
  logic [42:0] square_abs;
  logic [64:0] square_low;
  logic [63:0] square_high;
  logic [42:0] cube_abs;
  // the shift by 50 drops the low bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [85:0] square;
  /* verilator lint_on UNUSEDSIGNAL */

  assign square = 86'(square_low) + (86'(square_high) << 22);

  always_ff @(posedge clk) begin
    if (enable) begin
      square_low <= u_abs * u_abs[21:0];
      square_high <= u_abs * u_abs[42:22];
      square_abs <= u_abs;
      u_negative_q[0] <= u_negative;
      u2[0] <= square[85:50];
      cube_abs <= square_abs;
      u_negative_q[1] <= u_negative_q[0];
    end
  end

  // 4, 5, 6: u^3
  logic [57:0] cube_low;
  logic [56:0] cube_high;
  logic [78:0] cube;
  logic [29:0] u3_abs;

  always_ff @(posedge clk) begin
    if (enable) begin
      cube_low <= u2[0] * cube_abs[21:0];
      cube_high <= u2[0] * cube_abs[42:22];
      u_negative_q[2] <= u_negative_q[1];
      cube <= 79'(cube_low) + (79'(cube_high) << 22);
      u_negative_q[3] <= u_negative_q[2];
      u3_abs <= 30'(shift_magnitude(u_negative_q[3], WIDE_W'(cube)));
      u_negative_q[4] <= u_negative_q[3];
    end
  end

  // 7, 8, 9: u^3 / 3
  logic [54:0] third_low;
  logic [53:0] third_high;
  logic third_negative[2];
  logic [78:0] third;
  logic signed [47:0] t3;

  always_ff @(posedge clk) begin
    if (enable) begin
      third_low <= u3_abs * THIRD[24:0];
      third_high <= u3_abs * THIRD[48:25];
      third_negative[0] <= u_negative_q[4];
      third <= 79'(third_low) + (79'(third_high) << 25);
      third_negative[1] <= third_negative[0];
      t3 <= shift_signed(third_negative[1], WIDE_W'(third));
    end
  end

  // 10, 11: ln(1 + u) and its magnitude
  logic signed [52:0] ln1p;
  logic [44:0] ln1p_abs;
  logic ln1p_negative;

  always_ff @(posedge clk) begin
    if (enable) begin
      ln1p <= 53'(u[8]) - $signed({18'd0, u2[6][35:1]}) + 53'(t3);
      ln1p_abs <= ln1p[52] ? 45'(-ln1p) : 45'(ln1p);
      ln1p_negative <= ln1p[52];
    end
  end

  // 12, 13, 14: log2(1 + u)
  logic [70:0] log2_low;
  logic [69:0] log2_high;
  logic log2_negative[2];
  logic [WIDE_W-1:0] log2_product;
  logic signed [47:0] lg;

  always_ff @(posedge clk) begin
    if (enable) begin
      log2_low <= ln1p_abs * LOG2E[25:0];
      log2_high <= ln1p_abs * LOG2E[50:26];
      log2_negative[0] <= ln1p_negative;
      log2_product <= WIDE_W'(log2_low) + (WIDE_W'(log2_high) << 26);
      log2_negative[1] <= log2_negative[0];
      lg <= shift_signed(log2_negative[1], log2_product);
    end
  end

  // 15, 16: T with 50 fraction bits, and its magnitude
  logic signed [69:0] total;
  logic [68:0] total_abs;
  logic total_negative[3];

  always_ff @(posedge clk) begin
    if (enable) begin
      total <= (70'(exp_sum[13]) <<< 50) + $signed({20'd0, table_log[13]}) + 70'(lg);
      total_abs <= total[69] ? 69'(-total) : 69'(total);
      total_negative[0] <= total[69];
    end
  end

  // 17, 18: times ln 2
  logic [ 85:0] part0;
  logic [ 85:0] part1;
  logic [ 84:0] part2;
  logic [118:0] product;

  always_ff @(posedge clk) begin
    if (enable) begin
      part0 <= total_abs * LN2[16:0];
      part1 <= total_abs * LN2[33:17];
      part2 <= total_abs * LN2[49:34];
      total_negative[1] <= total_negative[0];
      product <= 119'(part0) + (119'(part1) << 17) + (119'(part2) << 34);
      total_negative[2] <= total_negative[1];
    end
  end

  // 19: normalize
  logic [127:0] normalized;
  logic [6:0] zeros;
  logic final_negative;
  logic final_zero;
  logic [127:0] final_norm;
  logic [7:0] final_exp;

  always_comb normalized = normalize128({product, 9'd0}, zeros);

  always_ff @(posedge clk) begin
    if (enable) begin
      final_negative <= total_negative[2];
      final_zero <= product == '0;
      final_norm <= normalized;
      final_exp <= 8'(145 - 32'(zeros));
    end
  end

  // round to FP32 and pack
  logic round_up;
  // bit 23 is the hidden bit
  /* verilator lint_off UNUSEDSIGNAL */
  logic [24:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  assign round_up = final_norm[103] & (final_norm[104] | (final_norm[102:0] != '0));
  assign rounded = {1'b0, final_norm[127:104]} + 25'(round_up);

  assign out_valid = valid[STAGES-1];
  assign out_meta = meta[STAGES-1];
  assign out_word = final_zero ? 32'h0 : {
    final_negative, final_exp + 8'(rounded[24]), rounded[24] ? 23'd0 : rounded[22:0]
  };

endmodule
