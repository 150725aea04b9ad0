module tb_append;
  import bza_pkg::*;

  localparam int unsigned LANE_SAMPLES = 40000;
  localparam int unsigned RECIP_SAMPLES = 4000;
  localparam int unsigned LANE_LATENCY = 3;

  logic clk = 1'b0;
  logic rst_n;
  int   errors = 0;

  always #5 clk = !clk;

  function automatic real pow2(input int exponent);
    real value = 1.0;
    if (exponent >= 0) for (int step = 0; step < exponent; step++) value = value * 2.0;
    else for (int step = 0; step < -exponent; step++) value = value / 2.0;
    return value;
  endfunction

  // exact value of a BF16 or FP32 magnitude as significand and exponent
  function automatic void decode_bf16(input logic [15:0] bits, output longint sig, output int exp);
    if (bits[14:7] == 0) begin
      sig = longint'(bits[6:0]);
      exp = -133;
    end else begin
      sig = longint'({1'b1, bits[6:0]});
      exp = int'(bits[14:7]) - 134;
    end
  endfunction

  function automatic void decode_fp32(input logic [31:0] bits, output longint sig, output int exp);
    if (bits[30:23] == 0) begin
      sig = longint'(bits[22:0]);
      exp = -149;
    end else begin
      sig = longint'({1'b1, bits[22:0]});
      exp = int'(bits[30:23]) - 150;
    end
  endfunction

  function automatic real e4m3_value(input logic [6:0] code);
    if (code[6:3] == 0) return real'(code[2:0]) * pow2(-9);
    return real'({1'b1, code[2:0]}) * pow2(int'(code[6:3]) - 10);
  endfunction

  // nearest E4M3 code by search over every finite code, ties to an even code
  function automatic logic [8:0] e4m3_reference(input logic [15:0] x, input logic [31:0] recip);
    longint x_sig;
    longint r_sig;
    int x_exp;
    int r_exp;
    real magnitude;
    real best_error;
    logic [6:0] best;
    decode_bf16(x, x_sig, x_exp);
    decode_fp32(recip, r_sig, r_exp);
    magnitude = real'(x_sig * r_sig) * pow2(x_exp + r_exp);
    if (magnitude > 464.0) return {1'b1, x[15], 7'h7E};
    best = '0;
    best_error = magnitude;
    for (int code = 1; code <= 8'h7E; code++) begin
      real error = e4m3_value(7'(code)) - magnitude;
      if (error < 0.0) error = -error;
      if (error < best_error || (error == best_error && code[0] == 1'b0)) begin
        best = 7'(code);
        best_error = error;
      end
    end
    return {1'b0, x[15], best};
  endfunction

  // lane under test
  logic [BF16_W-1:0] lane_x;
  logic [FP32_W-1:0] lane_recip;
  logic [FP8_W-1:0] lane_y;
  logic lane_saturated;

  bza_append_lane lane (
      .clk(clk),
      .enable(1'b1),
      .x(lane_x),
      .recip(lane_recip[FP32_W-2:0]),
      .y(lane_y),
      .saturated(lane_saturated)
  );

  // dividers under test
  logic div_start;
  logic [23:0] div_num_sig;
  logic signed [10:0] div_num_exp;
  logic [23:0] div_den_sig;
  logic signed [10:0] div_den_exp;
  logic div_floor;
  logic div_done;
  logic [FP32_W-1:0] div_result;

  bza_append_div div (
      .clk(clk),
      .rst_n(rst_n),
      .start(div_start),
      .num_sig(div_num_sig),
      .num_exp(div_num_exp),
      .den_sig(div_den_sig),
      .den_exp(div_den_exp),
      .floor_normal(div_floor),
      .done(div_done),
      .result(div_result)
  );

  // the result is the RNE quotient when the exact quotient lies within half an ulp
  function automatic logic quotient_ok(input longint num_sig, input int num_exp,
                                       input longint den_sig, input int den_exp,
                                       input logic [31:0] result);
    longint r_sig;
    int r_exp;
    logic signed [191:0] lhs;
    logic signed [191:0] low;
    logic signed [191:0] high;
    int shift;
    decode_fp32(result, r_sig, r_exp);
    if (result[31] || result[30:23] == 8'hFF || r_sig == 0) return 1'b0;
    // compare num * 2^num_exp against (4 r_sig +- 2) * den * 2^(r_exp - 2 + den_exp)
    shift = num_exp - (r_exp - 2 + den_exp);
    if (shift > 100 || shift < -100) return 1'b0;
    lhs  = 192'(num_sig);
    low  = 192'((4 * r_sig - 2) * den_sig);
    high = 192'((4 * r_sig + 2) * den_sig);
    if (r_sig == 64'h800000 && result[30:23] > 1) low = 192'((4 * r_sig - 1) * den_sig);
    if (shift >= 0) lhs = lhs <<< shift;
    else begin
      low  = low <<< -shift;
      high = high <<< -shift;
    end
    if (lhs < low || lhs > high) return 1'b0;
    if ((lhs == low || lhs == high) && r_sig[0]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic divide(input logic [23:0] num_sig, input int num_exp, input logic [23:0] den_sig,
                        input int den_exp, input logic floor_normal, output logic [31:0] result);
    @(negedge clk);
    div_start   = 1'b1;
    div_num_sig = num_sig;
    div_num_exp = 11'(num_exp);
    div_den_sig = den_sig;
    div_den_exp = 11'(den_exp);
    div_floor   = floor_normal;
    @(negedge clk);
    div_start = 1'b0;
    while (!div_done) @(negedge clk);
    result = div_result;
  endtask

  logic [8:0] expected[$];

  initial begin
    logic [31:0] result;
    logic [15:0] amax;
    rst_n = 1'b0;
    div_start = 1'b0;
    lane_x = '0;
    lane_recip = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // E4M3 rounding, one sample per cycle, results three cycles later
    for (int sample = 0; sample < LANE_SAMPLES + LANE_LATENCY; sample ++) begin
      @(negedge clk);
      if (sample >= LANE_LATENCY) begin
        logic [8:0] want;
        want = expected.pop_front();
        if (lane_y != want[7:0] || lane_saturated != want[8]) begin
          if (errors < 10) begin
            $display("lane: got %02h sat %0d, expected %02h sat %0d", lane_y, lane_saturated,
                     want[7:0], want[8]);
          end
          errors++;
        end
      end
      lane_x = 16'($urandom);
      if (lane_x[14:7] == 8'hFF) lane_x[14] = 1'b0;
      if (sample % 7 == 0) lane_x[14:0] = '0;
      lane_recip = 32'($urandom) & 32'h007F_FFFF;
      lane_recip[30:23] = 8'(int'(254 - int'(lane_x[14:7])) + $urandom_range(0, 24) - 12);
      if (lane_x[14:7] < 40) lane_recip[30:23] = 8'($urandom_range(200, 254));
      if (sample % 11 == 0) lane_recip[30:23] = '0;
      if (sample % 13 == 0) begin
        // exactly 464 and its neighbours
        lane_x = {1'($urandom), 8'd134, 7'h68};
        lane_recip = {1'b0, 8'd127, 23'($urandom_range(0, 2))};
      end
      expected.push_back(e4m3_reference(lane_x, lane_recip));
    end

    // page scales from every finite amax, floored to 2^-126
    for (int bits = 0; bits < 16'h7F80; bits++) begin
      longint sig;
      int exp;
      amax = 16'(bits);
      decode_bf16(amax, sig, exp);
      if (sig == 0) begin
        divide(24'h800000, -600, 24'hE00000, -15, 1'b1, result);
      end else begin
        int lead = 0;
        for (int b = 0; b < 8; b++) if (sig[b]) lead = b;
        divide(24'(sig << (23 - lead)), exp - (23 - lead), 24'hE00000, -15, 1'b1, result);
      end
      if (sig == 0 || real'(sig) * 2.0 ** exp < 448.0 * pow2(-126)) begin
        if (result != 32'h0080_0000 && !(result[30:23] == 1 && quotient_ok(
                sig, exp, 7, 6, result
            ))) begin
          if (errors < 10) $display("scale of %04h: got %08h, expected the floor", amax, result);
          errors++;
        end
      end else if (!quotient_ok(sig, exp, 7, 6, result)) begin
        if (errors < 10) $display("scale of %04h: got %08h", amax, result);
        errors++;
      end
    end

    // reciprocals of normal scales, subnormal results included
    for (int sample = 0; sample < RECIP_SAMPLES; sample ++) begin
      logic [31:0] scale;
      longint sig;
      int exp;
      scale = {1'b0, 8'($urandom_range(1, 254)), 23'($urandom)};
      if (sample % 5 == 0) scale[30:23] = 8'($urandom_range(250, 254));
      if (sample % 9 == 0) scale[22:0] = '0;
      decode_fp32(scale, sig, exp);
      divide(24'h800000, -23, 24'(sig), exp, 1'b0, result);
      if (!quotient_ok(1, 0, sig, exp, result)) begin
        if (errors < 10) $display("reciprocal of %08h: got %08h", scale, result);
        errors++;
      end
    end

    if (errors == 0) $display("tb_append: PASS");
    else $display("tb_append: FAIL, %0d errors", errors);
    $finish;
  end

endmodule
