package bza_append_pkg;
  import bza_pkg::*;

  localparam int unsigned SLOT_W = $clog2(BYPASS_JOBS);
  localparam int unsigned SRC_BEATS_PER_TOKEN = SRC_TOKEN_BYTES / BEAT_BYTES;
  localparam int unsigned SRC_BEAT_W = $clog2(MAX_QTOK * SRC_BEATS_PER_TOKEN);
  localparam int unsigned SRC_RAM_DEPTH = BYPASS_JOBS * MAX_QTOK * SRC_BEATS_PER_TOKEN;
  localparam int unsigned SRC_RAM_ADDR_W = $clog2(SRC_RAM_DEPTH);
  localparam int unsigned SRC_LANES = BEAT_BYTES / 2;
  localparam int unsigned QUARTER_BITS = SRC_LANES * FP8_W;
  localparam int unsigned BF16_MAG_W = BF16_W - 1;
  localparam int unsigned SAT_W = 10;
  localparam int unsigned NUM_QUEUES = 6;

  // tracker ranges of one append, in reservation and write order
  localparam int unsigned NUM_RANGES = 5;
  localparam int unsigned RANGE_W = $clog2(NUM_RANGES);
  localparam logic [RANGE_W-1:0] RANGE_PAIR = 3'd0;
  localparam logic [RANGE_W-1:0] RANGE_K0 = 3'd1;
  localparam logic [RANGE_W-1:0] RANGE_V0 = 3'd2;
  localparam logic [RANGE_W-1:0] RANGE_K1 = 3'd3;
  localparam logic [RANGE_W-1:0] RANGE_V1 = 3'd4;

  // scale constants as significand and exponent
  localparam logic [23:0] SIG_ONE = 24'h800000;
  localparam logic signed [10:0] EXP_ONE = -11'sd23;
  localparam logic [23:0] SIG_E4M3_MAX = 24'hE00000;
  localparam logic signed [10:0] EXP_E4M3_MAX = -11'sd15;
  localparam logic [FP32_W-1:0] SCALE_FLOOR = 32'h0080_0000;

  // one taken append, with the positions split over at most two pages
  typedef struct packed {
    logic [JOB_W-1:0]   job;
    logic [QTOK_W-1:0]  qtok;
    logic [BLOCK_W-1:0] block0;
    logic [BLOCK_W-1:0] block1;
    logic [3:0]         offset0;
    logic               two_pages;
    logic [QTOK_W-1:0]  count0;
    logic               opened0;
    logic               has_open;
    logic [1:0]         open_index;
    logic [ADDR_W-1:0]  table_ptr;
    logic [ADDR_W-1:0]  source_ptr;
    logic [ADDR_W-1:0]  pool_base;
    logic [ADDR_W-1:0]  scale_base;
    logic [31:0]        pool_pages;
    logic [HEAD_W-1:0]  kv_head;
    logic [HEAD_W-1:0]  kv_heads;
  } append_job_t;

  // one failure seen by a stage
  typedef struct packed {
    logic              report;
    status_e           status;
    logic [ADDR_W-1:0] addr;
  } append_fail_t;

endpackage
