package tb_fetch_pkg;
  import bza_pkg::*;

  localparam logic [ADDR_W-1:0] KV_BASE = 64'h0000_0010_0000_0000;
  localparam logic [ADDR_W-1:0] META_BASE = 64'h0000_0020_0000_0000;
  localparam logic [ADDR_W-1:0] COMB_BASE = 64'h0000_0030_0000_0000;
  localparam int unsigned PART_SHIFT = 20;
  localparam int unsigned BLOCK_SHIFT = 12;
  localparam int unsigned CLOCK_PERIOD = 10;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // results
  int unsigned checks_passed;
  int unsigned checks_failed;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      checks_passed++;
    end else begin
      checks_failed++;
      $display("[%0t] FAIL: %s", $time, what);
      if (checks_failed >= 20) begin
        $fatal(1, "tb_fetch: stopping after %0d failures", checks_failed);
      end
    end
  endfunction

  // xorshift64* generator, one object per stimulus source
  /* verilator lint_off DECLFILENAME */
  class random_source;
    longint unsigned state;

    function new(input longint unsigned seed, input int unsigned salt);
      state = seed ^ (64'h9E37_79B9_7F4A_7C15 * (64'(salt) + 1));
      if (state == 0) begin
        state = 64'h1;
      end
      void'(next());
    endfunction

    function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned range(input int unsigned low, input int unsigned high);
      longint unsigned span;
      span = 64'(high - low) + 1;
      return low + int'((next() >> 16) % span);
    endfunction

    function bit pct(input int unsigned percent);
      return range(0, 99) < percent;
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

  // memory contents are a hash of the 64-byte line address
  function automatic logic [AXI_DATA_W-1:0] mem_line(input logic [ADDR_W-1:0] addr);
    logic [AXI_DATA_W-1:0] line;
    logic [31:0] word;
    logic [ADDR_W-1:0] line_addr;
    line_addr = addr >> 6;
    for (int i = 0; i < AXI_DATA_W / 32; i++) begin
      word = line_addr[31:0] * 32'h9E37_79B1 + 32'(i) * 32'h85EB_CA6B + line_addr[63:32];
      word ^= word >> 15;
      word *= 32'h2C1B_3C6D;
      word ^= word >> 12;
      line[i*32+:32] = word;
    end
    return line;
  endfunction

  function automatic logic [TOKEN_BITS-1:0] token_data(input logic [ADDR_W-1:0] addr);
    return {mem_line(addr + 64), mem_line(addr)};
  endfunction

  function automatic logic [ADDR_W-1:0] page_addr(input int unsigned uid, input int unsigned block,
                                                  input bit is_v);
    return KV_BASE + (ADDR_W'(uid) << PART_SHIFT) + (ADDR_W'(block) << BLOCK_SHIFT)
        + (ADDR_W'(is_v) << PAGE_SHIFT);
  endfunction

  function automatic logic [ADDR_W-1:0] token_addr(input int unsigned uid, input int unsigned block,
                                                   input bit is_v, input int unsigned pos);
    int unsigned offset;
    offset = TOKEN_BYTES * (pos % PAGE_TOKENS);
    return page_addr(uid, block, is_v) + ADDR_W'(offset);
  endfunction

  // memory model settings
  int unsigned mem_lat_min = 10;
  int unsigned mem_lat_max = 40;
  int unsigned mem_stall_pct = 0;
  int unsigned mem_arready_pct = 100;
  int unsigned mem_exokay_pct = 0;
  int unsigned mem_port_delay[NUM_PORTS] = '{default: 0};
  bit mem_interleave = 1'b0;
  longint unsigned mem_seed = 1;
  int unsigned mem_epoch = 0;

  // injected error responses, by burst address
  int err_beat[logic [ADDR_W-1:0]];
  logic [1:0] err_resp[logic [ADDR_W-1:0]];

  // KV bursts the testbench expects, by burst address (port 0 for K, 1 for V)
  typedef struct {
    int unsigned len;
    int unsigned port;
    int unsigned uid;
    bit issued;
  } kv_burst_t;

  kv_burst_t kv_bursts[logic [ADDR_W-1:0]];
  int unsigned kv_issued[int unsigned];
  int unsigned kv_open[int unsigned];
  longint unsigned poison_time[int unsigned];
  int unsigned kv_late_ar[int unsigned];
  longint unsigned kv_beats_sent;
  int unsigned port_peak[NUM_PORTS];
  int unsigned meta_peak[NUM_PORTS];
  int unsigned meta_spread[NUM_META_REQ][NUM_PORTS];

  // scratch reads of the combiner on every port
  int unsigned comb_pct = 0;
  int unsigned comb_open[NUM_PORTS];
  longint unsigned comb_issued;
  longint unsigned comb_answered;

  function automatic void clear_tracking();
    err_beat.delete();
    err_resp.delete();
    kv_bursts.delete();
    kv_issued.delete();
    kv_open.delete();
    poison_time.delete();
    kv_late_ar.delete();
    kv_beats_sent = 0;
    comb_issued   = 0;
    comb_answered = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_peak[p] = 0;
      meta_peak[p] = 0;
      for (int r = 0; r < NUM_META_REQ; r++) begin
        meta_spread[r][p] = 0;
      end
    end
  endfunction

endpackage
