package bza_wb_pkg;
  import bza_pkg::*;

  // partition queue
  localparam int unsigned SLOTS = 8;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned PENDING_W = 10;

  // owners of output bursts: slots first, then combine entries
  localparam int unsigned OWNERS = SLOTS + COMB_ENTRIES;
  localparam int unsigned OWNER_W = $clog2(OWNERS);

  // write queues and bursts
  localparam int unsigned BEAT_ADDR_W = ADDR_W - 6;
  localparam int unsigned BURST_LEN_W = 4;
  localparam int unsigned WRQ_DEPTH = 8;
  localparam int unsigned OWNER_DEPTH = 64;
  localparam int unsigned LSE_ENTRIES = 2;
  localparam int unsigned LSE_BEAT_OFFSET = LSE_OFFSET / BEAT_BYTES;
  localparam int unsigned SCRATCH_ROW_BEATS = SCRATCH_ROW_BYTES / BEAT_BYTES;
  localparam int unsigned WORDS_PER_BEAT = AXI_DATA_W / FP64_W;

  // scratch records and the reads of the combiner
  localparam int unsigned STRIDE_W = PART_CNT_W + 5;
  localparam int unsigned COMB_GROUPS = HEAD_DIM / WORDS_PER_BEAT;
  localparam int signed SKIP_LIMIT = -700;

  // fp64 fields
  localparam int unsigned FP64_FRAC_W = 52;
  localparam int unsigned FP64_EXP_W = 11;
  localparam int unsigned FP64_BIAS = 1023;
  localparam logic [FP64_W-1:0] FP64_NEG_INF = 64'hFFF0_0000_0000_0000;
  localparam int unsigned QUOTIENT_EXP_W = 13;

  typedef logic [FP64_W-1:0] fp64_t;

  // the combiner's buffer
  localparam int unsigned COMB_REGION_W = $clog2(COMB_PORT_BURSTS);
  localparam int unsigned COMB_PAIR_W = $clog2(MAX_BURST_BEATS / 2);
  localparam int unsigned COMB_BANK_DEPTH = COMB_PORT_BURSTS * MAX_BURST_BEATS / 2;
  localparam int unsigned COMB_BEAT_W = $clog2(MAX_BURST_BEATS);
  localparam int unsigned COMB_COUNT_W = $clog2(MAX_BURST_BEATS + 1);
  localparam int unsigned COMB_ORDER_DEPTH = NUM_PORTS * COMB_PORT_BURSTS + COMB_ENTRIES;
  localparam int unsigned RECORD_POS_W = $clog2(SCRATCH_ROW_BEATS);
  localparam int unsigned MSTAR_WORD = 2;
  localparam int unsigned COMB_TURN_BEATS = 512;
  localparam int unsigned COMB_LONG_RECORDS = 120;

  // a scratch burst of the combiner, or the end of an entry's reads, in request order
  typedef struct packed {
    logic                     marker;
    logic [COMB_ENTRY_W-1:0]  entry;
    logic [PORT_W-1:0]        port;
    logic [COMB_REGION_W-1:0] region;
    logic [COMB_BEAT_W-1:0]   beats_m1;
    logic                     mstar;
    logic                     row_end;
    logic [ADDR_W-1:0]        addr;
  } comb_order_t;

  // one quarter row on its way to the output divider
  typedef struct packed {
    logic [OWNER_W-1:0]          owner;
    logic                        combined;
    logic [ROW_W-1:0]            row;
    logic [QUARTER_W-1:0]        quarter;
    logic                        last_row;
    logic [QTOK_W-1:0]           qtok;
    logic [ADDR_W-1:0]           out_ptr;
    logic signed [REF_MAX_W-1:0] ref_max;
  } quarter_t;

  // a finished burst waiting for its address handshake
  typedef struct packed {
    logic [BEAT_ADDR_W-1:0] addr;
    logic [BURST_LEN_W-1:0] len;
    logic [OWNER_W-1:0]     owner;
  } burst_t;

  // log-sum-exp words of one job
  typedef struct packed {
    logic [MAX_ROWS-1:0][FP32_W-1:0] words;
    logic [ADDR_W-1:0]               out_ptr;
    logic [QTOK_W-1:0]               qtok;
    logic [OWNER_W-1:0]              owner;
  } lse_entry_t;

  function automatic logic [BURST_LEN_W-1:0] lse_beats(input logic [QTOK_W-1:0] qtok);
    return BURST_LEN_W'(({1'b0, qtok} + 1'b1) >> 1);
  endfunction

  function automatic logic [PENDING_W-1:0] output_beats(input logic [QTOK_W-1:0] qtok);
    return PENDING_W'(32 * qtok) + PENDING_W'(lse_beats(qtok));
  endfunction

  // beats from a job's scratch address to the row-0 record of partition index, and
  // between the records of two rows, 17 beats a record
  function automatic logic [STRIDE_W-1:0] record_beats(input logic [PART_CNT_W-1:0] index);
    return (STRIDE_W'(index) << 4) + STRIDE_W'(index);
  endfunction

  function automatic logic [PENDING_W-1:0] scratch_beats(input logic [QTOK_W-1:0] qtok);
    return PENDING_W'(GROUP_HEADS * SCRATCH_ROW_BEATS) * PENDING_W'(qtok);
  endfunction

  // a combine of more than COMB_LONG_RECORDS records, P x 8n, is long
  function automatic logic comb_long(input logic [QTOK_W-1:0] qtok,
                                     input logic [PART_CNT_W-1:0] count);
    return (PART_CNT_W + QTOK_W)'(count) * (PART_CNT_W + QTOK_W)'(qtok) >
        (PART_CNT_W + QTOK_W)'(COMB_LONG_RECORDS / GROUP_HEADS);
  endfunction

  function automatic logic [OWNER_W-1:0] entry_owner(input logic [COMB_ENTRY_W-1:0] entry);
    return OWNER_W'(SLOTS) + OWNER_W'(entry);
  endfunction

  // shift left until the top bit is set, by halving steps
  function automatic logic [63:0] normalize64(input logic [63:0] value, output logic [5:0] zeros);
    logic [63:0] shifted;
    shifted  = value;
    zeros[5] = shifted[63:32] == '0;
    if (zeros[5]) shifted = shifted << 32;
    zeros[4] = shifted[63:48] == '0;
    if (zeros[4]) shifted = shifted << 16;
    zeros[3] = shifted[63:56] == '0;
    if (zeros[3]) shifted = shifted << 8;
    zeros[2] = shifted[63:60] == '0;
    if (zeros[2]) shifted = shifted << 4;
    zeros[1] = shifted[63:62] == '0;
    if (zeros[1]) shifted = shifted << 2;
    zeros[0] = !shifted[63];
    if (zeros[0]) shifted = shifted << 1;
    return shifted;
  endfunction

  // every step shifts all 128 bits, so the low half is brought up with the high half
  function automatic logic [127:0] normalize128(input logic [127:0] value,
                                                output logic [6:0] zeros);
    logic [127:0] shifted;
    shifted  = value;
    zeros[6] = shifted[127:64] == '0;
    if (zeros[6]) shifted = shifted << 64;
    zeros[5] = shifted[127:96] == '0;
    if (zeros[5]) shifted = shifted << 32;
    zeros[4] = shifted[127:112] == '0;
    if (zeros[4]) shifted = shifted << 16;
    zeros[3] = shifted[127:120] == '0;
    if (zeros[3]) shifted = shifted << 8;
    zeros[2] = shifted[127:124] == '0;
    if (zeros[2]) shifted = shifted << 4;
    zeros[1] = shifted[127:126] == '0;
    if (zeros[1]) shifted = shifted << 2;
    zeros[0] = !shifted[127];
    if (zeros[0]) shifted = shifted << 1;
    return shifted;
  endfunction

  // a reference maximum as fp64, exact, minus infinity for an empty row
  function automatic fp64_t ref_max_fp64(input logic signed [REF_MAX_W-1:0] value,
                                         input logic empty);
    logic [REF_MAX_W-1:0] magnitude;
    // the hidden bit and the zero tail are not stored
    /* verilator lint_off UNUSEDSIGNAL */
    logic [63:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [5:0] zeros;
    magnitude = value[REF_MAX_W-1] ? REF_MAX_W'(-value) : REF_MAX_W'(value);
    shifted   = normalize64({magnitude, {(64 - REF_MAX_W) {1'b0}}}, zeros);
    if (empty) begin
      return FP64_NEG_INF;
    end else if (magnitude == '0) begin
      return '0;
    end
    return {
      value[REF_MAX_W-1],
      FP64_EXP_W'(FP64_BIAS + REF_MAX_W - 1) - FP64_EXP_W'(zeros),
      shifted[62:11]
    };
  endfunction

endpackage
