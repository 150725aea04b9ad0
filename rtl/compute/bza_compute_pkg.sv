package bza_compute_pkg;
  import bza_pkg::*;

  // decoded operands
  localparam int unsigned Q_MANT_W = 8;
  localparam int unsigned Q_EXP_W = 8;
  localparam int unsigned KV_MANT_W = 4;
  localparam int unsigned KV_EXP_W = 4;
  localparam int unsigned SCALE_MANT_W = 24;
  localparam int unsigned SCALE_EXP_W = 8;

  // dot product
  localparam int unsigned PROD_W = Q_MANT_W + KV_MANT_W;
  localparam int unsigned KEY_W = 9;
  localparam int unsigned ALIGN_W = PROD_W + DOT_GUARD;
  localparam int unsigned ALIGN_SHIFT_W = 6;
  localparam int unsigned DOT_MAG_W = DOT_SUM_W - 1;
  localparam int unsigned DOT_LZ_W = 6;
  localparam int signed DOT_BIAS = 168;
  localparam int unsigned GROUP_SIZE = 16;
  localparam int unsigned GROUPS = HEAD_DIM / GROUP_SIZE;

  // score scaling
  localparam int unsigned PRODUCT_W = 2 * SIG_W;
  localparam int unsigned SHIFT_W = 7;
  localparam int signed SAT_SHIFT = 16;

  // softmax
  localparam int unsigned KO_W = 18;
  localparam int unsigned EXP2_INDEX_W = 6;
  localparam int unsigned EXP2_REST_W = SCORE_FRAC - EXP2_INDEX_W;
  localparam logic [SIG_W-1:0] EXP2_H3 = 32'h0E35_846C;
  localparam logic [SIG_W-1:0] EXP2_H2 = 32'h3D7F_7BFF;
  localparam logic [SIG_W-1:0] EXP2_H1 = 32'hB172_17F8;
  localparam int unsigned PV_PRODUCT_W = SIG_W + SCALE_MANT_W;
  localparam int signed SUM_EXP_BIAS = 43;
  localparam int signed PV_EXP_BIAS = 175;
  localparam int unsigned SUM_TERM_SHIFT = 4 + TERM_SHIFT;

  // accumulation
  localparam int unsigned ACC_TERM_W = TERM_W + TERM_SHIFT + 1;
  localparam int unsigned ACC_DIFF_W = 7;
  localparam int unsigned ACC_GROW_BIT = 53;

  // pipeline depths
  localparam int unsigned DOT_STAGES = 7;
  localparam int unsigned SCORE_STAGES = 11;
  localparam int unsigned FACTOR_STAGES = 3;
  localparam int unsigned SOFTMAX_STAGES = 11;
  localparam int unsigned SUM_STAGE = 9;
  localparam int unsigned V_REQ_STAGE = SOFTMAX_STAGES - V_PULL_LATENCY;
  localparam int unsigned PV_DRAIN_STAGES = 2;

  // e4m3 significand and exponent from the code without its sign; nan codes decode as zero,
  // subnormals take exponent 1
  function automatic logic [KV_MANT_W-1:0] e4m3_mant(input logic [FP8_W-2:0] magnitude);
    if (magnitude == '1) return '0;
    return {magnitude[FP8_W-2-:KV_EXP_W] != '0, magnitude[KV_MANT_W-2:0]};
  endfunction

  function automatic logic [KV_EXP_W-1:0] e4m3_exp(input logic [KV_EXP_W-1:0] field);
    return (field == '0) ? KV_EXP_W'(1) : field;
  endfunction

endpackage
