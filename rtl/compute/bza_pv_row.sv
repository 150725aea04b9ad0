module bza_pv_row
  import bza_pkg::*;
  import bza_compute_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       in_valid,
    input logic                                       in_first,
    input logic                                       in_last,
    input logic                                       in_kill,
    input logic                                       in_live,
    input logic        [           SIG_W-1:0]         in_sig,
    input logic signed [       ACC_EXP_W-1:0]         in_exp,
    input row_state_t                                 in_end_state,
    input logic        [HEAD_DIM-1:0][KV_MANT_W-1:0] v_mant_q0,
    input logic        [HEAD_DIM-1:0][ KV_EXP_W-1:0] v_exp_q0,
    input logic        [        HEAD_DIM-1:0]         v_neg_q0,
    input logic        [HEAD_DIM-1:0][ KV_EXP_W-1:0] v_exp_q1,
    input logic        [        HEAD_DIM-1:0]         v_live_q1,
    input logic                                       rd_enable,
    input logic                                       rd_hit,
    input logic        [       QUARTER_W-1:0]         rd_quarter,
    output acc_t       [  LANES_PER_BEAT-1:0]         read_acc,
    output row_state_t                                read_state
);

  // end state, final with the prob beat
  row_state_t state_q;
  logic       state_pick_q;

  always_ff @(posedge clk) begin
    if (in_valid && in_last) state_q <= in_end_state;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) state_pick_q <= 1'b0;
    else if (rd_enable) state_pick_q <= rd_hit;
  end

  assign read_state = state_pick_q ? state_q : '0;

  // one lane group per quarter row
  acc_t [LANES_PER_BEAT-1:0] quarter_acc[QUARTERS];

  for (genvar q = 0; q < QUARTERS; q++) begin : g_quarter
    localparam int unsigned BASE = q * LANES_PER_BEAT;

    bza_pv_lanes #(
        .LANES(LANES_PER_BEAT)
    ) u_lanes (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_first (in_first),
        .in_last  (in_last),
        .in_kill  (in_kill),
        .in_live  (in_live),
        .in_sig   (in_sig),
        .in_exp   (in_exp),
        .v_mant_q0(v_mant_q0[BASE+:LANES_PER_BEAT]),
        .v_exp_q0 (v_exp_q0[BASE+:LANES_PER_BEAT]),
        .v_neg_q0 (v_neg_q0[BASE+:LANES_PER_BEAT]),
        .v_exp_q1 (v_exp_q1[BASE+:LANES_PER_BEAT]),
        .v_live_q1(v_live_q1[BASE+:LANES_PER_BEAT]),
        .rd_enable(rd_enable),
        .rd_pick  (rd_hit && rd_quarter == QUARTER_W'(q)),
        .read_acc (quarter_acc[q])
    );
  end

  always_comb begin
    read_acc = '0;
    for (int unsigned q = 0; q < QUARTERS; q++) read_acc = read_acc | quarter_acc[q];
  end

endmodule
