package bza_pkg;

  // bus widths
  localparam int unsigned ADDR_W = 64;
  localparam int unsigned AXI_DATA_W = 512;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;

  // read ports
  localparam int unsigned NUM_PORTS = 4;
  localparam int unsigned PORT_W = $clog2(NUM_PORTS);
  localparam int unsigned PORT_OUTSTANDING = 8;
  localparam int unsigned KV_GUARANTEED = 4;
  localparam int unsigned META_MAX_OUTSTANDING = PORT_OUTSTANDING - KV_GUARANTEED;
  localparam int unsigned MAX_BURST_BEATS = 32;
  localparam int unsigned KV_ID_BASE = 0;
  localparam int unsigned META_ID_BASE = 8;
  localparam int unsigned COMB_ID_BASE = 12;
  localparam int unsigned COMB_PORT_BURSTS = 3;

  // attention geometry
  localparam int unsigned HEAD_DIM = 128;
  localparam int unsigned GROUP_HEADS = 8;
  localparam int unsigned MAX_QTOK = 4;
  localparam int unsigned MAX_ROWS = GROUP_HEADS * MAX_QTOK;
  localparam int unsigned ROW_W = $clog2(MAX_ROWS);
  localparam int unsigned QTOK_W = 3;
  localparam int unsigned LANES_PER_BEAT = 32;
  localparam int unsigned QUARTERS = HEAD_DIM / LANES_PER_BEAT;
  localparam int unsigned QUARTER_W = $clog2(QUARTERS);

  // paging
  localparam int unsigned PAGE_TOKENS = 16;
  localparam int unsigned TOKEN_BYTES = 128;
  localparam int unsigned TOKEN_BITS = TOKEN_BYTES * 8;
  localparam int unsigned PAGE_BYTES = PAGE_TOKENS * TOKEN_BYTES;
  localparam int unsigned PAGE_SHIFT = 11;
  localparam int unsigned MAX_CONTEXT = 131072;
  localparam int unsigned POS_W = 17;
  localparam int unsigned LEN_W = 18;
  localparam int unsigned BLOCK_W = POS_W - 4;
  localparam int unsigned PART_IDX_W = 13;
  localparam int unsigned PART_CNT_W = 14;
  localparam int unsigned DEFAULT_PART_LEN = 4096;
  localparam int unsigned BT_ENTRY_INVALID_BIT = 31;

  // job and sequence tables
  localparam int unsigned NUM_JOBS = 64;
  localparam int unsigned JOB_W = $clog2(NUM_JOBS);
  localparam int unsigned NUM_SEQ = 256;
  localparam int unsigned SEQ_W = $clog2(NUM_SEQ);
  localparam int unsigned HEAD_W = 8;
  localparam int unsigned DESC_IDX_W = 16;
  localparam int unsigned FETCH_SLOTS = 4;
  localparam int unsigned FSLOT_W = $clog2(FETCH_SLOTS);
  localparam int unsigned RELEASE_AHEAD = 4;
  localparam int unsigned WALK_SLOTS = FETCH_SLOTS + RELEASE_AHEAD;
  localparam int unsigned WSLOT_W = $clog2(WALK_SLOTS);
  localparam int unsigned COMPUTE_SLOTS = 2;

  // fetch path storage
  localparam int unsigned REORDER_BEATS = 256;
  localparam int unsigned REORDER_SLOTS = 8;
  localparam int unsigned TC_LINES = 32;
  localparam int unsigned TC_ENTRIES = 16;
  localparam int unsigned V_PULL_LATENCY = 2;

  // memory formats
  localparam int unsigned DESC_BYTES = 64;
  localparam int unsigned CPL_BYTES = 16;
  localparam int unsigned Q_ROW_BYTES = 256;
  localparam int unsigned OUT_ROW_BYTES = 256;
  localparam int unsigned LSE_OFFSET = 8192;
  localparam int unsigned SRC_TOKEN_BYTES = 512;
  localparam int unsigned SCRATCH_ROW_BYTES = 1088;
  localparam int unsigned SCRATCH_ACC_OFFSET = 64;
  localparam int unsigned SCRATCH_PART_BYTES = MAX_ROWS * SCRATCH_ROW_BYTES;

  // write manager IDs
  localparam logic [AXI_ID_W-1:0] WID_RESULT = 4'd0;
  localparam logic [AXI_ID_W-1:0] WID_COMPLETION = 4'd1;
  localparam logic [AXI_ID_W-1:0] WID_APPEND = 4'd2;

  // metadata requesters
  localparam int unsigned META_REQ_DESC = 0;
  localparam int unsigned META_REQ_TABLE = 1;
  localparam int unsigned META_REQ_SCALE = 2;
  localparam int unsigned META_REQ_QUERY = 3;
  localparam int unsigned META_REQ_SOURCE = 4;
  localparam int unsigned META_REQ_APPEND_SCALE = 5;
  localparam int unsigned NUM_META_REQ = 6;

  // pending-write tracker
  localparam int unsigned TRACK_ENTRIES = 16;
  localparam int unsigned TRACK_W = $clog2(TRACK_ENTRIES);
  localparam int unsigned TRACK_CHECK_KV = NUM_META_REQ;
  localparam int unsigned NUM_READ_CHECKS = NUM_META_REQ + 1;

  // append path
  localparam int unsigned BYPASS_JOBS = 6;
  localparam int unsigned APPEND_IDX_W = $clog2(MAX_QTOK);
  localparam int unsigned DEP_MARK_LATENCY = 2;

  // combine queue of the write-back unit
  localparam int unsigned COMB_ENTRIES = 4;
  localparam int unsigned COMB_ENTRY_W = $clog2(COMB_ENTRIES);

  // error reporters into the job queue
  localparam int unsigned ERR_SRC_WALK = 0;
  localparam int unsigned ERR_SRC_QUERY = 1;
  localparam int unsigned ERR_SRC_FETCH = 2;
  localparam int unsigned ERR_SRC_WB = 3;
  localparam int unsigned ERR_SRC_APPEND = 4;
  localparam int unsigned NUM_ERR_SRC = 5;

  // writers behind the write arbiter
  localparam int unsigned WRITER_RESULT = 0;
  localparam int unsigned WRITER_COMPLETION = 1;
  localparam int unsigned WRITER_APPEND = 2;
  localparam int unsigned NUM_WRITERS = 3;

  // numerics
  localparam int unsigned BF16_W = 16;
  localparam int unsigned FP8_W = 8;
  localparam int unsigned FP32_W = 32;
  localparam int unsigned FP64_W = 64;
  localparam int unsigned DOT_GUARD = 24;
  localparam int unsigned DOT_SUM_W = 44;
  localparam int unsigned SIG_W = 32;
  localparam int unsigned EXP_W = 12;
  localparam int unsigned SCORE_FRAC = 32;
  localparam int unsigned SCORE_W = 48;
  localparam int unsigned REF_MAX_W = 17;
  localparam int unsigned OFFSET_W = 18;
  localparam int unsigned PROB_FLOOR = 320;
  localparam int unsigned TERM_W = 36;
  localparam int unsigned TERM_SHIFT = 8;
  localparam int unsigned ACC_W = 56;
  localparam int unsigned ACC_EXP_W = 20;
  localparam logic [SIG_W-1:0] LOG2E_SIG = 32'hB8AA3B29;
  localparam logic [FP8_W-1:0] E4M3_MAX_BITS = 8'h7E;

  // status codes
  typedef enum logic [7:0] {
    ST_OK             = 8'h00,
    ST_DESC_INVALID   = 8'h01,
    ST_TABLE_FAULT    = 8'h02,
    ST_SCALE_FAULT    = 8'h03,
    ST_READ_ERROR     = 8'h04,
    ST_WRITE_ERROR    = 8'h05,
    ST_QUERY_INVALID  = 8'h06,
    ST_SOURCE_INVALID = 8'h07,
    ST_DEPENDENCY     = 8'h08,
    ST_ABORTED        = 8'h09
  } status_e;

  // job states seen in the status window
  typedef enum logic [2:0] {
    JS_FREE    = 3'd0,
    JS_QUEUED  = 3'd1,
    JS_RUNNING = 3'd2,
    JS_ENDING  = 3'd3,
    JS_DONE    = 3'd4
  } job_state_e;

  // register offsets
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_BASE_LO = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_BASE_HI = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_SIZE = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_PROD = 12'h01C;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_CONS = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL_BASE_LO = 12'h030;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL_BASE_HI = 12'h034;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL_SIZE = 12'h038;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL_PROD = 12'h03C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL_CONS = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 12'h050;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h054;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_COAL_COUNT = 12'h058;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_COAL_TIMER = 12'h05C;
  localparam logic [AXIL_ADDR_W-1:0] REG_PART_LEN = 12'h060;
  localparam logic [AXIL_ADDR_W-1:0] REG_SOFTMAX_SCALE = 12'h064;
  localparam logic [AXIL_ADDR_W-1:0] REG_POOL_BASE_LO = 12'h068;
  localparam logic [AXIL_ADDR_W-1:0] REG_POOL_BASE_HI = 12'h06C;
  localparam logic [AXIL_ADDR_W-1:0] REG_POOL_PAGES = 12'h070;
  localparam logic [AXIL_ADDR_W-1:0] REG_SCALE_BASE_LO = 12'h074;
  localparam logic [AXIL_ADDR_W-1:0] REG_SCALE_BASE_HI = 12'h078;
  localparam logic [AXIL_ADDR_W-1:0] REG_KV_HEADS = 12'h07C;
  localparam logic [AXIL_ADDR_W-1:0] REG_ABORT = 12'h080;
  localparam logic [AXIL_ADDR_W-1:0] REG_SEQ_CLEAR = 12'h084;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_CODE = 12'h100;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_DESC = 12'h104;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_ADDR_LO = 12'h108;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_ADDR_HI = 12'h10C;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_CLEAR = 12'h110;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_BASE = 12'h200;
  localparam logic [AXIL_ADDR_W-1:0] REG_SEQ_FAILED_BASE = 12'h300;
  localparam logic [AXIL_ADDR_W-1:0] REG_JOB_STATUS_BASE = 12'h400;
  localparam logic [AXIL_DATA_W-1:0] BLOCK_ID = 32'h425A_4131;

  // counters, in register order from REG_CNT_BASE
  localparam int unsigned CNT_JOBS_DONE = 0;
  localparam int unsigned CNT_JOBS_FAILED = 1;
  localparam int unsigned CNT_KV_TOKENS = 2;
  localparam int unsigned CNT_BUSY_CYCLES = 3;
  localparam int unsigned CNT_SATURATIONS = 4;
  localparam int unsigned CNT_READ_ERRORS = 5;
  localparam int unsigned CNT_WRITE_ERRORS = 6;
  localparam int unsigned CNT_ABORTS = 7;
  localparam int unsigned NUM_COUNTERS = 8;

  // interrupt status bits
  localparam int unsigned IRQ_COMPLETION = 0;
  localparam int unsigned IRQ_JOB_ERROR = 1;
  localparam int unsigned IRQ_RING_ERROR = 2;
  localparam int unsigned IRQ_W = 3;

  // configuration latched per job
  typedef struct packed {
    logic [LEN_W-1:0]  part_len;
    logic [FP32_W-1:0] softmax_scale;
    logic [ADDR_W-1:0] pool_base;
    logic [31:0]       pool_pages;
    logic [ADDR_W-1:0] scale_base;
    logic [HEAD_W-1:0] kv_heads;
  } cfg_t;

  // validated job
  typedef struct packed {
    logic [JOB_W-1:0]      job;
    logic [DESC_IDX_W-1:0] desc_index;
    logic [SEQ_W-1:0]      seq;
    logic [HEAD_W-1:0]     kv_head;
    logic [QTOK_W-1:0]     qtok;
    logic                  append;
    logic [LEN_W-1:0]      len;
    logic [31:0]           tag;
    logic [ADDR_W-1:0]     table_ptr;
    logic [ADDR_W-1:0]     query_ptr;
    logic [ADDR_W-1:0]     out_ptr;
    logic [ADDR_W-1:0]     scratch_ptr;
    logic [ADDR_W-1:0]     source_ptr;
    cfg_t                  cfg;
  } job_t;

  // one partition in a fetch slot
  typedef struct packed {
    logic [FSLOT_W-1:0]    fslot;
    logic [PART_IDX_W-1:0] index;
    logic [PART_CNT_W-1:0] count;
    logic [POS_W-1:0]      first;
    logic [LEN_W-1:0]      tokens;
    logic                  last;
    job_t                  job;
  } part_t;

  // one block of a partition, from the walker to the fetch issue logic
  typedef struct packed {
    logic [JOB_W-1:0]   job;
    logic [FSLOT_W-1:0] fslot;
    logic [ADDR_W-1:0]  k_addr;
    logic [ADDR_W-1:0]  v_addr;
    logic [POS_W-1:0]   pos;
    logic [3:0]         offset;
    logic [4:0]         tokens;
    logic [LEN_W-1:0]   mask_base;
    logic [QTOK_W-1:0]  qtok;
    logic               bypass;
    logic               last;
    logic               fault;
  } block_t;

  // sideband that travels with every K token into the compute path
  typedef struct packed {
    logic [JOB_W-1:0]  job;
    logic [POS_W-1:0]  pos;
    logic [LEN_W-1:0]  mask_base;
    logic [QTOK_W-1:0] qtok;
    logic [FP32_W-1:0] k_scale;
    logic [FP32_W-1:0] v_scale;
    logic              first;
    logic              last;
    logic              kill;
  } token_t;

  // pre-scale factor, value sig * 2^exp
  typedef struct packed {
    logic [SIG_W-1:0]        sig;
    logic signed [EXP_W-1:0] exp;
  } factor_t;

  // one accumulator or running sum
  typedef struct packed {
    logic                        empty;
    logic signed [ACC_W-1:0]     value;
    logic signed [ACC_EXP_W-1:0] exp;
  } acc_t;

  // per-row softmax state seen at the drain
  typedef struct packed {
    logic                        empty;
    logic signed [REF_MAX_W-1:0] ref_max;
    logic [OFFSET_W-1:0]         offset;
    acc_t                        sum;
  } row_state_t;

endpackage
