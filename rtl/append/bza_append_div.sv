module bza_append_div
  import bza_pkg::*;
  import bza_append_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic [23:0] num_sig,
    input logic signed [10:0] num_exp,
    input logic [23:0] den_sig,
    input logic signed [10:0] den_exp,
    input logic floor_normal,
    output logic done,
    output logic [FP32_W-1:0] result
);

  localparam int unsigned QUOT_W = 26;
  localparam int unsigned STEP_W = $clog2(QUOT_W + 1);

  typedef enum logic [1:0] {
    DIV_IDLE,
    DIV_STEP,
    DIV_ROUND
  } div_state_e;

  div_state_e state;
  logic [STEP_W-1:0] steps_left;
  logic [QUOT_W-1:0] remainder;
  logic [QUOT_W-1:0] quotient;
  logic [23:0] divisor;
  logic signed [10:0] exp_diff;
  logic floor_q;

  logic fits;
  logic [QUOT_W-1:0] reduced;

  assign fits = remainder >= {2'b0, divisor};
  assign reduced = fits ? remainder - {2'b0, divisor} : remainder;

  // restoring division, one quotient bit per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= DIV_IDLE;
      done  <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        DIV_IDLE: begin
          if (start) begin
            state <= DIV_STEP;
          end
        end
        DIV_STEP: begin
          if (steps_left == STEP_W'(1)) begin
            state <= DIV_ROUND;
          end
        end
        default: begin
          state <= DIV_IDLE;
          done  <= 1'b1;
        end
      endcase
    end
  end

  logic sticky_q;

  always_ff @(posedge clk) begin
    if (state == DIV_IDLE && start) begin
      remainder <= {2'b0, num_sig};
      quotient <= '0;
      divisor <= den_sig;
      exp_diff <= num_exp - den_exp;
      floor_q <= floor_normal;
      steps_left <= STEP_W'(QUOT_W);
    end else if (state == DIV_STEP) begin
      remainder  <= {reduced[QUOT_W-2:0], 1'b0};
      quotient   <= {quotient[QUOT_W-2:0], fits};
      steps_left <= steps_left - 1'b1;
      sticky_q   <= reduced != '0;
    end
  end

  // round to FP32, subnormal results kept unless floored
  logic [23:0] sig;
  logic guard;
  logic sticky;
  logic signed [10:0] biased;
  // the hidden bit is implied
  /* verilator lint_off UNUSEDSIGNAL */
  logic [24:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [10:0] denorm_shift;
  logic [5:0] shift;
  logic [56:0] wide;
  logic [23:0] kept;
  logic low_guard;
  logic low_sticky;
  logic [23:0] sub_rounded;
  logic [FP32_W-1:0] packed_result;

  always_comb begin
    if (quotient[QUOT_W-1]) begin
      sig = quotient[25:2];
      guard = quotient[1];
      sticky = sticky_q || quotient[0];
      biased = exp_diff - 11'sd25 + 11'sd2 + 11'sd150;
    end else begin
      sig = quotient[24:1];
      guard = quotient[0];
      sticky = sticky_q;
      biased = exp_diff - 11'sd25 + 11'sd1 + 11'sd150;
    end

    rounded = {1'b0, sig} + 25'(guard && (sticky || sig[0]));

    denorm_shift = 11'sd1 - biased;
    shift = (denorm_shift > 11'sd32) ? 6'd32 : 6'(denorm_shift);
    wide = {sig, guard, 32'b0} >> shift;
    kept = wide[56:33];
    low_guard = wide[32];
    low_sticky = sticky || (wide[31:0] != '0);
    sub_rounded = kept + 24'(low_guard && (low_sticky || kept[0]));

    if (biased >= 11'sd1) begin
      if (rounded[24]) begin
        packed_result = {1'b0, 8'(biased + 11'sd1), 23'b0};
      end else begin
        packed_result = {1'b0, 8'(biased), rounded[22:0]};
      end
    end else if (floor_q) begin
      packed_result = SCALE_FLOOR;
    end else begin
      packed_result = {1'b0, 7'b0, sub_rounded};
    end
  end

  always_ff @(posedge clk) begin
    if (state == DIV_ROUND) begin
      result <= packed_result;
    end
  end

endmodule
