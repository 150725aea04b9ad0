package bza_front_pkg;
  import bza_pkg::*;

  // register field widths
  localparam int unsigned RING_SIZE_W = 4;
  localparam int unsigned RING_SIZE_MIN = 1;
  localparam int unsigned RING_SIZE_MAX = 15;
  localparam int unsigned COAL_COUNT_W = 16;
  localparam int unsigned COAL_TIMER_W = 24;
  localparam int unsigned KV_BEAT_COUNT_W = 34;
  localparam int unsigned PART_LEN_ALIGN = 16;

  // descriptor fetch
  localparam int unsigned DESC_BURST_MAX = 8;
  localparam int unsigned DESC_BURST_W = $clog2(DESC_BURST_MAX + 1);
  localparam int unsigned DESC_PENDING = 16;
  localparam int unsigned DESC_SHIFT = 6;
  localparam int unsigned PAGE_4K_SHIFT = 12;

  // completion records
  localparam int unsigned CPL_SHIFT = 4;
  localparam int unsigned CPL_INFLIGHT = 8;
  localparam int unsigned CPL_LANES = BEAT_BYTES / CPL_BYTES;
  localparam int unsigned CPL_LANE_W = $clog2(CPL_LANES);
  localparam logic [2:0] AXI_SIZE_64B = 3'd6;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // descriptor fields, bits of the 512-bit beat
  localparam int unsigned DF_SEQ = 0;
  localparam int unsigned DF_HEAD = 8;
  localparam int unsigned DF_QTOK = 16;
  localparam int unsigned DF_QTOK_W = 4;
  localparam int unsigned DF_APPEND = 24;
  localparam int unsigned DF_LEN = 32;
  localparam int unsigned DF_TAG = 64;
  localparam int unsigned DF_TABLE = 128;
  localparam int unsigned DF_QUERY = 192;
  localparam int unsigned DF_OUT = 256;
  localparam int unsigned DF_SCRATCH = 320;
  localparam int unsigned DF_SOURCE = 384;

  typedef struct packed {
    logic [31:0]           zero;
    logic [31:0]           saturations;
    logic [31:0]           tag;
    logic                  phase;
    logic [5:0]            reserved;
    logic                  committed;
    status_e               status;
    logic [DESC_IDX_W-1:0] desc_index;
  } cpl_record_t;

  // one word of the JOB_STATUS window
  typedef struct packed {
    logic                  in_use;
    logic [3:0]            reserved;
    job_state_e            state;
    status_e               status;
    logic [DESC_IDX_W-1:0] desc_index;
  } job_status_t;

endpackage
