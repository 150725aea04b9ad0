module bza_pv
  import bza_pkg::*;
  import bza_compute_pkg::*;
#(
    parameter int unsigned ROWS = MAX_ROWS
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [TOKEN_BITS-1:0] v_data,

    bza_prob_if.sink   prob_in,
    bza_drain_if.array drain
);

  localparam int unsigned LANE_W = $clog2(LANES_PER_BEAT);

  // prob beat and v data input register
  logic                         valid_q0;
  logic                         first_q0;
  logic                         last_q0;
  logic        [      ROWS-1:0] live_q0;
  logic        [     SIG_W-1:0] sig_q0   [ROWS];
  logic signed [ ACC_EXP_W-1:0] exp_q0   [ROWS];
  logic        [TOKEN_BITS-1:0] value_q0;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_q0 <= 1'b0;
    else valid_q0 <= prob_in.valid;
    first_q0 <= prob_in.tok.first;
    last_q0  <= prob_in.tok.last;
    live_q0  <= prob_in.term_valid;
    sig_q0   <= prob_in.term_sig;
    exp_q0   <= prob_in.term_exp;
    value_q0 <= v_data;
  end

  // v decode, shared by every row
  logic [KV_MANT_W-1:0] v_mant_q0 [HEAD_DIM];
  logic [ KV_EXP_W-1:0] v_exp_q0  [HEAD_DIM];
  logic [ HEAD_DIM-1:0] v_neg_q0;
  logic [ HEAD_DIM-1:0] v_live_q0;

  always_comb begin
    for (int unsigned d = 0; d < HEAD_DIM; d++) begin
      logic [FP8_W-1:0] code;
      code = value_q0[d*FP8_W+:FP8_W];
      v_neg_q0[d] = code[FP8_W-1];
      v_mant_q0[d] = e4m3_mant(code[FP8_W-2:0]);
      v_exp_q0[d] = e4m3_exp(code[FP8_W-2-:KV_EXP_W]);
      v_live_q0[d] = v_mant_q0[d] != '0;
    end
  end

  // term stage
  logic                        first_q1;
  logic                        valid_q1;
  logic        [     ROWS-1:0] live_q1;
  logic signed [ACC_EXP_W-1:0] exp_q1    [    ROWS];
  logic        [ KV_EXP_W-1:0] v_exp_q1  [HEAD_DIM];
  logic        [ HEAD_DIM-1:0] v_live_q1;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_q1 <= 1'b0;
    else valid_q1 <= valid_q0;
    first_q1  <= first_q0;
    live_q1   <= live_q0;
    exp_q1    <= exp_q0;
    v_exp_q1  <= v_exp_q0;
    v_live_q1 <= v_live_q0;
  end

  // terms p * v, two's complement scaled by 2^8, one lane per row and dimension
  localparam int unsigned LANES = ROWS * HEAD_DIM;

  logic        [     LANES-1:0] lane_live;
  logic signed [ACC_TERM_W-1:0] term_q1   [LANES];
  logic signed [ ACC_EXP_W-1:0] cur_exp   [LANES];
  logic signed [ ACC_EXP_W-1:0] nxt_exp   [LANES];
  acc_t                         lane_acc  [LANES];

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [TERM_W-1:0] magnitude;
      logic              negative;
      negative  = v_neg_q0[lane%HEAD_DIM];
      magnitude = TERM_W'(sig_q0[lane/HEAD_DIM] * v_mant_q0[lane%HEAD_DIM]) + {TERM_W{negative}};
      term_q1[lane] <= {1'b0, magnitude, {TERM_SHIFT{negative}}} ^ {ACC_TERM_W{negative}};
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_live[lane] = valid_q1 && live_q1[lane/HEAD_DIM] && v_live_q1[lane%HEAD_DIM];
      cur_exp[lane]   = exp_q1[lane/HEAD_DIM] + ACC_EXP_W'(v_exp_q1[lane%HEAD_DIM]);
      nxt_exp[lane]   = exp_q0[lane/HEAD_DIM] + ACC_EXP_W'(v_exp_q0[lane%HEAD_DIM]);
    end
  end

  bza_acc_lane #(
      .LANES(LANES)
  ) u_lanes (
      .clk      (clk),
      .rst_n    (rst_n),
      .cur_first(valid_q1 && first_q1),
      .cur_live (lane_live),
      .cur_term (term_q1),
      .cur_exp  (cur_exp),
      .nxt_exp  (nxt_exp),
      .acc      (lane_acc)
  );

  // drain set
  logic       end_q         [1:PV_DRAIN_STAGES];
  logic       drain_valid_q;
  logic       drain_kill_q;
  token_t     drain_tok_q;
  row_state_t drain_state_q [             ROWS];
  acc_t       drain_acc_q   [            LANES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned s = 1; s <= PV_DRAIN_STAGES; s++) end_q[s] <= 1'b0;
    end else begin
      end_q[1] <= valid_q0 && last_q0;
      for (int unsigned s = 2; s <= PV_DRAIN_STAGES; s++) end_q[s] <= end_q[s-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_valid_q <= 1'b0;
    end else if (end_q[PV_DRAIN_STAGES]) begin
      drain_valid_q <= 1'b1;
    end else if (drain.free) begin
      drain_valid_q <= 1'b0;
    end
  end

  // the end states and sideband are final with the beat, the accumulators three cycles later
  always_ff @(posedge clk) begin
    if (prob_in.valid && prob_in.tok.last) begin
      drain_kill_q  <= prob_in.tok.kill;
      drain_tok_q   <= prob_in.tok;
      drain_state_q <= prob_in.end_state;
    end
    if (end_q[PV_DRAIN_STAGES] && !drain_kill_q) drain_acc_q <= lane_acc;
  end

  // quarter-row read, data one cycle later
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < LANES_PER_BEAT; i++) begin
      drain.rd_acc[i] <= drain_acc_q[{drain.rd_row, drain.rd_quarter, LANE_W'(i)}];
    end
    drain.rd_state <= drain_state_q[drain.rd_row];
  end

  assign drain.valid = drain_valid_q;
  assign drain.kill  = drain_kill_q;
  assign drain.tok   = drain_tok_q;

endmodule
