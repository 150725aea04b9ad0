package bza_fetch_pkg;
  import bza_pkg::*;

  // reorder buffer geometry
  localparam int unsigned KV_SLOT_W = $clog2(REORDER_SLOTS);
  localparam int unsigned SLOT_BEATS = REORDER_BEATS / REORDER_SLOTS;
  localparam int unsigned SLOT_TOKENS = SLOT_BEATS / 2;
  localparam int unsigned BEAT_COUNT_W = $clog2(SLOT_BEATS + 1);
  localparam int unsigned TOKEN_IDX_W = $clog2(SLOT_TOKENS);
  localparam int unsigned BANK_DEPTH = REORDER_BEATS / 2;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned SLOT_COUNT_W = KV_SLOT_W + 1;
  localparam int unsigned PORT_PAIRS = NUM_PORTS / 2;
  localparam int unsigned PAIR_W = $clog2(PORT_PAIRS);

  // read ports
  localparam int unsigned OUTSTANDING_W = $clog2(PORT_OUTSTANDING + 1);
  localparam logic [2:0] SIZE_BEAT = 3'd6;
  localparam logic [2:0] SIZE_NARROW = 3'd3;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned BOUNDARY_SHIFT = 12;
  localparam int unsigned BOUNDARY_BEATS = (1 << BOUNDARY_SHIFT) / BEAT_BYTES;
  localparam int unsigned ROOM_W = $clog2(BOUNDARY_BEATS + 1);
  localparam int unsigned AR_QUEUE_DEPTH = 2;

  // metadata hub: one burst slot per metadata ID, and response regions that outlive the burst
  localparam int unsigned META_SLOTS = META_MAX_OUTSTANDING;
  localparam int unsigned META_SLOT_W = $clog2(META_SLOTS);
  localparam int unsigned META_REGIONS = 2 * META_SLOTS;
  localparam int unsigned META_REGION_W = $clog2(META_REGIONS);
  localparam int unsigned META_BUF_DEPTH = META_REGIONS * MAX_BURST_BEATS;
  localparam int unsigned BEAT_IDX_W = $clog2(MAX_BURST_BEATS);
  localparam int unsigned META_REQ_W = $clog2(NUM_META_REQ);
  localparam int unsigned META_ORDER_DEPTH = NUM_PORTS * META_SLOTS;
  // the job queue leaves read-ahead descriptors in the hub until the scheduler takes the job,
  // so it is held to four unread bursts to keep the regions for the walker and Q
  localparam int unsigned META_DESC_ORDER_DEPTH = META_SLOTS;
  // readers that may leave their answers unread without bound, while the others take every beat
  localparam logic [NUM_META_REQ-1:0] META_HOLDING_READERS = NUM_META_REQ'((1 << META_REQ_DESC)
      | (1 << META_REQ_QUERY));
  localparam int unsigned RSP_QUEUE_DEPTH = 2;

  // issue and merge
  // A memory block takes a reorder slot on both ports of its pair, so one entry per slot
  // leaves room for the bypass and closing records of the partitions beside those blocks.
  localparam int unsigned BLOCK_QUEUE_DEPTH = NUM_PORTS * REORDER_SLOTS;
  localparam int unsigned PULL_QUEUE_DEPTH = 32;
  localparam int unsigned CREDIT_W = 4;
  localparam int unsigned OWED_W = TOKEN_IDX_W + 1;
  localparam int unsigned BURST_COUNT_W = $clog2(NUM_PORTS * REORDER_SLOTS + 1);

  typedef struct packed {
    logic [AXI_ID_W-1:0]  id;
    logic [ADDR_W-1:0]    addr;
    logic [AXI_LEN_W-1:0] len;
    logic [2:0]           size;
  } ar_req_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    logic                  err;
    logic                  last;
  } r_beat_t;

  // KV burst waiting for its port
  typedef struct packed {
    ar_req_t            ar;
    logic [FSLOT_W-1:0] fslot;
  } kv_ar_t;

  // block record as the merge stage sees it
  typedef struct packed {
    logic [JOB_W-1:0]     job;
    logic [FSLOT_W-1:0]   fslot;
    logic [POS_W-1:0]     pos;
    logic [TOKEN_IDX_W:0] tokens;
    logic [LEN_W-1:0]     mask_base;
    logic [QTOK_W-1:0]    qtok;
    logic                 last;
    logic                 bypass;
    logic                 scaled;
    logic                 issued;
    logic [PAIR_W-1:0]    pair;
    logic [KV_SLOT_W-1:0] slot;
  } kv_block_t;

  // scale pair of a memory block, from the walker
  typedef struct packed {
    logic [FP32_W-1:0] k_scale;
    logic [FP32_W-1:0] v_scale;
    logic              bad;
  } scale_t;

  // token awaiting its V pull
  typedef struct packed {
    logic                    bypass;
    logic [JOB_W-1:0]        job;
    logic [APPEND_IDX_W-1:0] index;
    logic [PAIR_W-1:0]       pair;
    logic [KV_SLOT_W-1:0]    slot;
    logic [TOKEN_IDX_W-1:0]  token;
  } pull_t;

  // metadata burst in a requester's response order
  typedef struct packed {
    logic [PORT_W-1:0]        port;
    logic [META_REGION_W-1:0] region;
    logic [BEAT_IDX_W-1:0]    beats_m1;
    logic                     last;
  } meta_order_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
    logic                  err;
  } meta_rsp_t;

endpackage
