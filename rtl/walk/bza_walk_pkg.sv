package bza_walk_pkg;
  import bza_pkg::*;

  // translation cache geometry
  localparam int unsigned SLOT_LINES = TC_LINES / WALK_SLOTS;
  localparam int unsigned RING_W = $clog2(SLOT_LINES);
  localparam int unsigned TC_INDEX_W = $clog2(TC_LINES);
  localparam int unsigned ENTRY_W = 32;
  localparam int unsigned ENTRY_INDEX_W = $clog2(TC_ENTRIES);
  localparam int unsigned LINE_ADDR_W = ADDR_W - $clog2(BEAT_BYTES);
  localparam int unsigned TABLE_LINE_W = BLOCK_W - ENTRY_INDEX_W;
  localparam int unsigned LINE_CNT_W = TABLE_LINE_W + 1;
  localparam int unsigned PREFETCH_AHEAD = 2;
  localparam int unsigned TABLE_TAGS = 16;
  localparam int unsigned TABLE_OUT_W = 3;

  // pending block buffer, deep enough to cover the scale-pair latency and to hold the
  // blocks of partitions that wait for their grant
  localparam int unsigned PEND_DEPTH = 32;
  localparam int unsigned PEND_W = $clog2(PEND_DEPTH);

  localparam int unsigned PAGE_W = 32;
  localparam int unsigned HEADS_M1_W = HEAD_W + 1;

  typedef enum logic [2:0] {
    WS_OK    = 3'd0,
    WS_KILL  = 3'd1,
    WS_TABLE = 3'd2,
    WS_READ  = 3'd3,
    WS_SCALE = 3'd4
  } walk_status_e;

  // one translated block on its way to the pending buffer
  typedef struct packed {
    logic [WSLOT_W-1:0] slot;
    walk_status_e       status;
    logic               bypass;
    logic               last;
    logic [POS_W-1:0]   pos;
    logic [3:0]         offset;
    logic [4:0]         tokens;
    logic [ADDR_W-1:0]  k_addr;
    logic [ADDR_W-1:0]  meta_addr;
  } pend_t;

endpackage
