module bza_pv_lanes
  import bza_pkg::*;
  import bza_compute_pkg::*;
#(
    parameter int unsigned LANES = LANES_PER_BEAT
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 in_valid,
    input logic                                 in_first,
    input logic                                 in_last,
    input logic                                 in_kill,
    input logic                                 in_live,
    input logic        [         SIG_W-1:0]     in_sig,
    input logic signed [     ACC_EXP_W-1:0]     in_exp,
    input logic        [LANES-1:0][KV_MANT_W-1:0] v_mant_q0,
    input logic        [LANES-1:0][ KV_EXP_W-1:0] v_exp_q0,
    input logic        [     LANES-1:0]         v_neg_q0,
    input logic        [LANES-1:0][ KV_EXP_W-1:0] v_exp_q1,
    input logic        [     LANES-1:0]         v_live_q1,
    input logic                                 rd_enable,
    input logic                                 rd_pick,
    output acc_t       [     LANES-1:0]         read_acc
);

  // Keep the group a module of its own in Verilator, so the model holds the lane code
  // once instead of once for every group of the 32-row array.
  /*verilator no_inline_module*/

  // own copy of the row's prob beat
  logic                        valid_q0;
  logic                        first_q0;
  logic                        end_q0;
  logic                        live_q0;
  logic        [    SIG_W-1:0] sig_q0;
  logic signed [ACC_EXP_W-1:0] exp_q0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q0 <= 1'b0;
      end_q0   <= 1'b0;
    end else begin
      valid_q0 <= in_valid;
      end_q0   <= in_valid && in_last && !in_kill;
    end
  end

  always_ff @(posedge clk) begin
    first_q0 <= in_first;
    live_q0  <= in_live;
    sig_q0   <= in_sig;
    exp_q0   <= in_exp;
  end

  // term stage
  logic                        valid_q1;
  logic                        first_q1;
  logic                        live_q1;
  logic signed [ACC_EXP_W-1:0] exp_q1;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_q1 <= 1'b0;
    else valid_q1 <= valid_q0;
    first_q1 <= first_q0;
    live_q1  <= live_q0;
    exp_q1   <= exp_q0;
  end

  // terms p * v, two's complement scaled by 2^8
  logic        [     LANES-1:0] lane_live;
  logic signed [ACC_TERM_W-1:0] term_q1   [LANES];
  logic signed [ ACC_EXP_W-1:0] cur_exp   [LANES];
  logic signed [ ACC_EXP_W-1:0] nxt_exp   [LANES];
  acc_t                         lane_acc  [LANES];

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [TERM_W-1:0] magnitude;
      logic              negative;
      negative = v_neg_q0[lane];
      magnitude = TERM_W'(sig_q0 * v_mant_q0[lane]) + {TERM_W{negative}};
      term_q1[lane] <= {1'b0, magnitude, {TERM_SHIFT{negative}}} ^ {ACC_TERM_W{negative}};
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_live[lane] = valid_q1 && live_q1 && v_live_q1[lane];
      cur_exp[lane]   = exp_q1 + ACC_EXP_W'(v_exp_q1[lane]);
      nxt_exp[lane]   = exp_q0 + ACC_EXP_W'(v_exp_q0[lane]);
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

  // drain copy, loaded when the last add of a partition is complete
  logic load_q[1:PV_DRAIN_STAGES];
  acc_t drain_q [LANES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned s = 1; s <= PV_DRAIN_STAGES; s++) load_q[s] <= 1'b0;
    end else begin
      load_q[1] <= end_q0;
      for (int unsigned s = 2; s <= PV_DRAIN_STAGES; s++) load_q[s] <= load_q[s-1];
    end
  end

  always_ff @(posedge clk) begin
    if (load_q[PV_DRAIN_STAGES]) drain_q <= lane_acc;
  end

  // read select, first stage of the drain read
  logic pick_q;

  always_ff @(posedge clk) begin
    if (!rst_n) pick_q <= 1'b0;
    else if (rd_enable) pick_q <= rd_pick;
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) read_acc[lane] = pick_q ? drain_q[lane] : '0;
  end

endmodule
