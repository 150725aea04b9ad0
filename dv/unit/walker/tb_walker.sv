// testbench processes keep their bookkeeping in blocking assignments
/* verilator lint_off BLKSEQ */
module tb_walker;
  import bza_pkg::*;
  import tb_walker_mem_pkg::*;

  localparam int unsigned SEED_WALKER_MIXED = 32'h5741_4C4B;
  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned PAGE_SPAN = 1 << 19;
  localparam int unsigned FAULT_PAGE_BASE = 1 << 19;
  localparam int unsigned POOL_PAGES_DEFAULT = 1 << 20;

  typedef enum int {
    FAULT_NONE,
    FAULT_INVALID,
    FAULT_ODD,
    FAULT_BOUNDS,
    FAULT_SCALE_K,
    FAULT_SCALE_V,
    FAULT_TABLE_READ,
    FAULT_SCALE_READ
  } fault_e;

  typedef struct {
    int job;
    int len;
    int qtok;
    int part_len;
    int kv_head;
    int heads;
    logic [63:0] table_ptr;
    logic [63:0] pool_base;
    logic [63:0] scale_base;
    int pool_pages;
    bit append;
  } job_cfg_t;

  typedef struct {
    part_t part;
    int exp_first;
    int exp_count;
    bit has_fault;
    status_e fault_status;
    logic [63:0] fault_addr;
    bit killable;
    bit closed;
    // a bad scale pair is found after its block went out, and later blocks may follow it
    bit scale_fault;
    int fault_index;
  } part_info_t;

  typedef struct {
    bit care;
    logic [31:0] k_scale;
    logic [31:0] v_scale;
    bit bad;
  } scale_rec_t;

  typedef struct {
    logic [JOB_W-1:0] job;
    status_e status;
    logic [63:0] addr;
  } err_rec_t;

  logic clk;
  bit rst_n;
  bit hold_reset;
  bit present_now;
  logic [NUM_JOBS-1:0] job_kill;

  bza_part_if part_if ();
  bza_grant_if grant_if ();
  bza_block_if block_if ();
  bza_rd_if table_if ();
  bza_rd_if scale_if ();
  bza_retire_if retire_if ();
  bza_err_if err_if ();

  int table_latency_min;
  int table_latency_max;
  int scale_latency_min;
  int scale_latency_max;
  int hub_outstanding;
  int hub_accept_pct;
  int hub_stall_pct;

  bza_walker u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .part    (part_if),
      .grant   (grant_if),
      .blocks  (block_if),
      .table_rd(table_if),
      .scale_rd(scale_if),
      .retire  (retire_if),
      .err     (err_if),
      .job_kill(job_kill)
  );

  tb_walker_hub u_table_hub (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd             (table_if),
      .latency_min    (table_latency_min),
      .latency_max    (table_latency_max),
      .max_outstanding(hub_outstanding),
      .accept_pct     (hub_accept_pct),
      .stall_pct      (hub_stall_pct)
  );

  tb_walker_hub u_scale_hub (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd             (scale_if),
      .latency_min    (scale_latency_min),
      .latency_max    (scale_latency_max),
      .max_outstanding(hub_outstanding),
      .accept_pct     (hub_accept_pct),
      .stall_pct      (hub_stall_pct)
  );

  // scoreboard state
  part_info_t parts[$];
  block_t expected[$];
  logic [31:0] expected_k[$];
  logic [31:0] expected_v[$];
  scale_rec_t scale_expect[$];
  int scale_entries;
  int to_issue[$];
  int issued[$];
  err_rec_t expected_err[$];
  int record_part;
  int record_index;
  int retire_part;
  // fetch path model: partitions granted, and granted partitions that have left it
  int granted;
  int fetch_left;
  int grant_pct;
  longint fetch_free_at[$];
  int in_flight[NUM_JOBS];
  int waiting[NUM_JOBS];
  bit job_read_line[logic [63:0]];
  // highest table byte that a job may read, below its appended positions
  logic [63:0] table_limit[NUM_JOBS];
  int bypass_records;
  int next_fault_page;
  int passed;
  int failed;
  longint cycle;

  // sink and error port behaviour
  bit sink_paced;
  int sink_ready_pct;
  int sink_hold;
  int err_ready_pct;
  bit starve_watch;
  bit seen_record;
  int starve_cycles;

  // fault records seen, by cause
  int kill_records;
  int fault_records[status_e];

  // kill schedule, at a fixed cycle or a number of cycles after a partition's release
  int kill_job;
  longint kill_at;
  bit kill_clear;
  int kill_watch_part;
  int kill_watch_delay;
  // kills that came while taken records still owed pairs, or before any table line was read
  int kills_with_pairs_owed;
  int kills_before_line;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("tb_walker: FAIL at cycle %0d: %s", cycle, what);
      $fatal(1, "tb_walker: check failed");
    end
  endtask

  function automatic logic [31:0] random_scale();
    return {1'b0, 8'($urandom_range(150, 100)), 23'($urandom)};
  endfunction

  function automatic bit valid_scale(input logic [31:0] value);
    return value < 32'h7F80_0000 && value >= 32'h0080_0000;
  endfunction

  function automatic logic [31:0] bad_scale();
    case ($urandom_range(
        5
    ))
      0: return 32'h0000_0000;
      1: return 32'h8000_0000;
      2: return 32'h0000_0001;
      3: return 32'hBF80_0000;
      4: return 32'h7F80_0000;
      default: return 32'h7FC0_0000;
    endcase
  endfunction

  function automatic logic [63:0] entry_addr(input job_cfg_t cfg, input int block);
    return cfg.table_ptr + 64'(4 * block);
  endfunction

  // block table and scale pairs of a job, with at most one fault
  function automatic void build_tables(input job_cfg_t cfg, input fault_e fault,
                                       input int fault_block, input bit rewrite);
    int blocks;
    blocks = (cfg.len + 15) / 16;
    for (int b = 0; b < blocks; b++) begin
      logic [63:0] addr;
      logic [31:0] entry;
      logic [63:0] pair;
      addr = entry_addr(cfg, b);
      if (rewrite || !mem.exists(addr)) begin
        mem[addr] = 32'(2 * $urandom_range(PAGE_SPAN / 2 - 256));
      end
      entry = mem[addr];
      pair  = cfg.scale_base + 64'(entry + 32'(2 * cfg.kv_head)) * 64'd4;
      if (!mem.exists(pair)) begin
        mem[pair]   = random_scale();
        mem[pair+4] = random_scale();
      end
    end
    if (fault != FAULT_NONE) begin
      logic [63:0] addr;
      logic [63:0] pair;
      addr = entry_addr(cfg, fault_block);
      case (fault)
        FAULT_INVALID: mem[addr] = mem[addr] | 32'h8000_0000;
        FAULT_ODD: mem[addr] = mem[addr] | 32'h1;
        FAULT_BOUNDS: mem[addr] = 32'(cfg.pool_pages - 2 * cfg.heads + 1);
        FAULT_TABLE_READ: error_at[{addr[63:6], 6'b0}] = 1'b1;
        default: begin
          mem[addr] = 32'(next_fault_page);
          next_fault_page += 2 * cfg.heads;
          pair = cfg.scale_base + 64'(mem[addr] + 32'(2 * cfg.kv_head)) * 64'd4;
          mem[pair] = (fault == FAULT_SCALE_K) ? bad_scale() : random_scale();
          mem[pair+4] = (fault == FAULT_SCALE_V) ? bad_scale() : random_scale();
          if (fault == FAULT_SCALE_READ) begin
            error_at[pair] = 1'b1;
          end
        end
      endcase
    end
  endfunction

  // expected records of one partition, from the memory image
  function automatic void expect_part(input job_cfg_t cfg, input int index, input int count,
                                      input logic [FSLOT_W-1:0] slot, input bit killable);
    part_info_t info;
    int first;
    int tokens;
    int cut;
    int next_pos;
    first = index * cfg.part_len;
    tokens = (cfg.len - first < cfg.part_len) ? cfg.len - first : cfg.part_len;
    info.part = '0;
    info.part.fslot = slot;
    info.part.index = PART_IDX_W'(index);
    info.part.count = PART_CNT_W'(count);
    info.part.first = POS_W'(first);
    info.part.tokens = LEN_W'(tokens);
    info.part.last = index == count - 1;
    info.part.job.job = JOB_W'(cfg.job);
    info.part.job.kv_head = HEAD_W'(cfg.kv_head);
    info.part.job.qtok = QTOK_W'(cfg.qtok);
    info.part.job.len = LEN_W'(cfg.len);
    info.part.job.append = cfg.append;
    info.part.job.table_ptr = cfg.table_ptr;
    info.part.job.query_ptr = 64'hDEAD_0000;
    info.part.job.cfg.part_len = LEN_W'(cfg.part_len);
    info.part.job.cfg.pool_base = cfg.pool_base;
    info.part.job.cfg.pool_pages = 32'(cfg.pool_pages);
    info.part.job.cfg.scale_base = cfg.scale_base;
    info.part.job.cfg.kv_heads = HEAD_W'(cfg.heads);
    info.exp_first = expected.size();
    info.exp_count = 0;
    info.has_fault = 1'b0;
    info.fault_status = ST_OK;
    info.fault_addr = '0;
    info.killable = killable;
    info.closed = 1'b0;
    info.scale_fault = 1'b0;
    info.fault_index = -1;
    cut = cfg.append ? cfg.len - cfg.qtok : cfg.len;
    table_limit[cfg.job] = (cut == 0) ? 64'd0 : entry_addr(cfg, (cut - 1) / 16) | 64'h3F;
    next_pos = first;
    while (next_pos < first + tokens) begin
      block_t record;
      logic [63:0] addr;
      logic [31:0] entry;
      logic [31:0] page;
      logic [63:0] pair;
      int pos;
      int end_pos;
      int offset_bytes;
      pos = next_pos;
      end_pos = (first + tokens < 16 * (pos / 16) + 16) ? first + tokens : 16 * (pos / 16) + 16;
      if (pos < cut && end_pos > cut) begin
        end_pos = cut;
      end
      next_pos = end_pos;
      if (pos >= cut) begin
        record = '0;
        record.job = JOB_W'(cfg.job);
        record.fslot = slot;
        record.pos = POS_W'(pos);
        record.offset = 4'(pos % 16);
        record.tokens = 5'(end_pos - pos);
        record.mask_base = LEN_W'(cfg.len - cfg.qtok);
        record.qtok = QTOK_W'(cfg.qtok);
        record.bypass = 1'b1;
        record.last = end_pos == first + tokens;
        expected.push_back(record);
        expected_k.push_back('0);
        expected_v.push_back('0);
        info.exp_count++;
        continue;
      end
      addr = entry_addr(cfg, pos / 16);
      if (error_at.exists({addr[63:6], 6'b0})) begin
        info.has_fault = 1'b1;
        info.fault_status = ST_READ_ERROR;
        info.fault_addr = {addr[63:6], 6'b0};
        break;
      end
      entry = read_word(addr);
      if (entry[31] || entry[0] || 33'(entry) + 33'(2 * cfg.heads - 1) >= 33'(cfg.pool_pages)) begin
        info.has_fault = 1'b1;
        info.fault_status = ST_TABLE_FAULT;
        info.fault_addr = addr;
        break;
      end
      page = entry + 32'(2 * cfg.kv_head);
      pair = cfg.scale_base + 64'(4 * page);
      if (!info.has_fault && error_at.exists(pair)) begin
        info.has_fault = 1'b1;
        info.scale_fault = 1'b1;
        info.fault_index = info.exp_count;
        info.fault_status = ST_READ_ERROR;
        info.fault_addr = pair;
      end
      if (!info.has_fault && (!valid_scale(
              read_word(pair)
          ) || !valid_scale(
              read_word(pair + 4)
          ))) begin
        info.has_fault = 1'b1;
        info.scale_fault = 1'b1;
        info.fault_index = info.exp_count;
        info.fault_status = ST_SCALE_FAULT;
        info.fault_addr = valid_scale(read_word(pair)) ? pair + 4 : pair;
      end
      record = '0;
      record.job = JOB_W'(cfg.job);
      record.fslot = slot;
      offset_bytes = 128 * (pos % 16);
      record.k_addr = cfg.pool_base + 64'(page) * 64'd2048 + 64'(offset_bytes);
      record.v_addr = record.k_addr + 64'd2048;
      record.pos = POS_W'(pos);
      record.offset = 4'(pos % 16);
      record.tokens = 5'(end_pos - pos);
      record.mask_base = LEN_W'(cfg.len - cfg.qtok);
      record.qtok = QTOK_W'(cfg.qtok);
      record.last = end_pos == first + tokens;
      expected.push_back(record);
      expected_k.push_back(read_word(pair));
      expected_v.push_back(read_word(pair + 4));
      info.exp_count++;
    end
    if (info.has_fault && !killable) begin
      err_rec_t report;
      report.job = JOB_W'(cfg.job);
      report.status = info.fault_status;
      report.addr = info.fault_addr;
      expected_err.push_back(report);
    end
    to_issue.push_back(parts.size());
    waiting[cfg.job]++;
    parts.push_back(info);
  endfunction

  int slot_counter;

  function automatic void add_job(input job_cfg_t cfg, input bit killable);
    int count;
    count = (cfg.len + cfg.part_len - 1) / cfg.part_len;
    for (int k = 0; k < count; k++) begin
      expect_part(cfg, k, count, FSLOT_W'(slot_counter % FETCH_SLOTS), killable);
      slot_counter++;
    end
  endfunction

  function automatic job_cfg_t random_cfg(input int job, input int max_len);
    job_cfg_t cfg;
    cfg.job = job;
    cfg.qtok = $urandom_range(4, 1);
    cfg.len = $urandom_range(max_len, cfg.qtok);
    cfg.part_len = 16 * $urandom_range(64, 1);
    cfg.heads = $urandom_range(4, 1);
    cfg.kv_head = $urandom_range(cfg.heads - 1);
    cfg.table_ptr = {16'h0040, 8'(job), 34'($urandom) & 34'h3_FFFF_0000, 6'b0};
    cfg.pool_base = {20'h12345, 33'($urandom), 11'b0};
    cfg.scale_base = {24'h00ABCD, 34'($urandom) & 34'h3_FF00_0000, 6'b0};
    cfg.pool_pages = POOL_PAGES_DEFAULT;
    cfg.append = 1'b0;
    return cfg;
  endfunction

  // clock and cycle count
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("tb_walker: watchdog expired");
      $fatal(1, "tb_walker: watchdog");
    end
  end

  // progress watchdog
  localparam int unsigned STALL_LIMIT = 10000;

  logic progress;
  int unsigned stall_cycles = 0;

  assign progress = (part_if.valid && part_if.ready) || (block_if.valid && block_if.ready)
      || (table_if.rsp_valid && table_if.rsp_ready) || (scale_if.rsp_valid && scale_if.rsp_ready)
      || retire_if.valid || (err_if.valid && err_if.ready);

  always @(posedge clk) begin
    if (!rst_n || progress) stall_cycles <= 0;
    else stall_cycles <= stall_cycles + 1;
    if (stall_cycles >= STALL_LIMIT)
      $fatal(1, "tb_walker: no progress for %0d cycles", STALL_LIMIT);
  end

  // reset, released so that a partition can be presented in its first cycle
  always @(posedge clk) begin
    rst_n <= !hold_reset;
  end

  // partition driver, skipping partitions of killed jobs as the scheduler does
  always @(posedge clk) begin
    if (hold_reset) begin
      part_if.valid <= 1'b0;
    end else begin
      if (part_if.valid && part_if.ready) begin
        int id;
        id = to_issue.pop_front();
        issued.push_back(id);
        in_flight[parts[id].part.job.job]++;
        waiting[parts[id].part.job.job]--;
        if (id == kill_watch_part) begin
          kill_at = cycle + longint'(kill_watch_delay);
          kill_watch_part = -1;
        end
      end
      while (to_issue.size() != 0 && job_kill[parts[to_issue[0]].part.job.job] &&
             !(part_if.valid && !part_if.ready)) begin
        waiting[parts[to_issue[0]].part.job.job]--;
        void'(to_issue.pop_front());
      end
      if (part_if.valid && !part_if.ready) begin
        part_if.valid <= 1'b1;
      end else if (to_issue.size() != 0 && (present_now || $urandom_range(99) < 80)) begin
        part_if.valid <= 1'b1;
        part_if.part  <= parts[to_issue[0]].part;
      end else begin
        part_if.valid <= 1'b0;
      end
    end
  end

  // block sink
  always @(posedge clk) begin
    if (!rst_n) begin
      block_if.ready <= 1'b0;
      sink_hold = 0;
    end else begin
      if (starve_watch && seen_record && block_if.ready && !block_if.valid &&
          (to_issue.size() != 0 || record_part < issued.size())) begin
        starve_cycles++;
      end
      if (block_if.valid && block_if.ready) begin
        seen_record = 1'b1;
        check_record(block_if.block);
        sink_hold = (block_if.block.tokens > 1) ? int'(block_if.block.tokens) - 1 : 0;
      end else if (sink_hold > 0) begin
        sink_hold--;
      end
      if (sink_paced) begin
        block_if.ready <= sink_hold == 0;
      end else begin
        block_if.ready <= $urandom_range(99) < sink_ready_pct;
      end
    end
  end

  // Grants in release order while fewer than four granted partitions are in the fetch path. A
  // partition leaves it a few cycles after its last record, as after its final token.
  always @(posedge clk) begin
    if (!rst_n) begin
      grant_if.valid <= 1'b0;
    end else begin
      while (fetch_free_at.size() != 0 && fetch_free_at[0] <= cycle) begin
        void'(fetch_free_at.pop_front());
        fetch_left++;
      end
      if (granted < issued.size() && granted - fetch_left < FETCH_SLOTS &&
          $urandom_range(99) < grant_pct) begin
        grant_if.valid <= 1'b1;
        grant_if.job   <= parts[issued[granted]].part.job.job;
        granted++;
      end else begin
        grant_if.valid <= 1'b0;
      end
    end
  end

  task automatic check_record(input block_t record);
    part_info_t info;
    int id;
    logic [63:0] line;
    if (record_part >= issued.size()) begin
      check(1'b0, "block record without an issued partition");
      return;
    end
    id   = issued[record_part];
    info = parts[id];
    check(record_part < granted, $sformatf("record of partition %0d before its grant", id));
    check(record.job == info.part.job.job && record.fslot == info.part.fslot, $sformatf(
          "record job/slot, partition %0d", id));
    if (record.fault) begin
      check(record.last, "fault record carries last");
      if (info.has_fault && !info.killable) begin
        fault_records[info.fault_status]++;
        if (info.scale_fault) begin
          check(record_index > info.fault_index && record_index < info.exp_count, $sformatf(
                "closing record at block %0d of partition %0d, bad scale pair at block %0d",
                record_index,
                id,
                info.fault_index
                ));
        end else begin
          check(record_index == info.exp_count, $sformatf(
                "fault record at block %0d of partition %0d, expected %0d",
                record_index,
                id,
                info.exp_count
                ));
        end
      end else begin
        kill_records++;
        check(info.killable && record_index < info.exp_count, $sformatf(
              "unexpected fault record, partition %0d", id));
      end
      parts[id].closed = 1'b1;
      fetch_free_at.push_back(cycle + longint'(sink_paced ? 0 : $urandom_range(40)));
      record_part++;
      record_index = 0;
    end else begin
      block_t want;
      if (record_index >= info.exp_count) begin
        check(1'b0, $sformatf("extra record, partition %0d", id));
        return;
      end
      want = expected[info.exp_first+record_index];
      check(record == want, $sformatf(
            "record %0d of partition %0d: got %p expected %p", record_index, id, record, want));
      line = info.part.job.table_ptr + 64'(record.pos[POS_W-1:4]) * 64'd4;
      if (record.bypass) begin
        bypass_records++;
      end else begin
        scale_rec_t entry;
        entry.care = !info.killable && (!info.scale_fault || record_index <= info.fault_index);
        entry.k_scale = expected_k[info.exp_first+record_index];
        entry.v_scale = expected_v[info.exp_first+record_index];
        entry.bad = info.scale_fault && record_index == info.fault_index;
        scale_expect.push_back(entry);
        check(job_read_line.exists({record.job, line[63:6]}), $sformatf(
              "block of job %0d used table line %h without reading it", record.job, line));
      end
      record_index++;
      if (record.last) begin
        check(!info.has_fault || info.killable || info.scale_fault,
              "fault expected before the last block");
        if (info.scale_fault && !info.killable) begin
          fault_records[info.fault_status]++;
        end
        parts[id].closed = 1'b1;
        fetch_free_at.push_back(cycle + longint'(sink_paced ? 0 : $urandom_range(40)));
        record_part++;
        record_index = 0;
      end
    end
  endtask

  // scale pairs, one per memory record in record order, never ahead of the record
  always @(posedge clk) begin
    if (rst_n && block_if.scale_valid) begin
      scale_rec_t want;
      scale_entries++;
      if (scale_expect.size() == 0) begin
        check(1'b0, "scale pair without a taken memory record");
      end else begin
        want = scale_expect.pop_front();
        if (want.care) begin
          check(
              block_if.scale_bad == want.bad && (want.bad ||
                block_if.k_scale == want.k_scale && block_if.v_scale == want.v_scale),
              $sformatf(
              "scale pair %h %h bad %0d, expected %h %h bad %0d",
              block_if.k_scale,
              block_if.v_scale,
              block_if.scale_bad,
              want.k_scale,
              want.v_scale,
              want.bad
              ));
        end
      end
    end
  end

  // error reports
  always @(posedge clk) begin
    if (!rst_n) begin
      err_if.ready <= 1'b0;
    end else begin
      if (err_if.valid && err_if.ready) begin
        if (expected_err.size() == 0) begin
          check(1'b0, $sformatf("unexpected error report %p", err_if.status));
        end else begin
          err_rec_t want;
          want = expected_err.pop_front();
          check(err_if.job == want.job && err_if.status == want.status && err_if.addr == want.addr,
                $sformatf(
                "error report job %0d status %s addr %h, expected job %0d status %s addr %h",
                err_if.job,
                err_if.status.name(),
                err_if.addr,
                want.job,
                want.status.name(),
                want.addr
                ));
        end
      end
      err_if.ready <= $urandom_range(99) < err_ready_pct;
    end
  end

  // table reads seen per job, retirement and the kill schedule
  always @(posedge clk) begin
    if (!rst_n) begin
      job_kill <= '0;
    end else begin
      if (table_if.req_valid && table_if.req_ready) begin
        job_read_line[{table_if.req_job, table_if.req_addr[63:6]}] = 1'b1;
        check(table_if.req_addr <= table_limit[table_if.req_job], $sformatf(
              "job %0d read table line %h, beyond its last position before L - n",
              table_if.req_job,
              table_if.req_addr
              ));
        check(!table_if.req_narrow && table_if.req_beats_m1 == '0 && !table_if.req_check,
              "a table read is one unchecked 64-byte beat");
      end
      if (scale_if.req_valid && scale_if.req_ready) begin
        check(scale_if.req_narrow && scale_if.req_check,
              "a scale-pair read is narrow and checked against the write tracker");
      end
      if (retire_if.valid) begin
        check_retire();
      end
      if (kill_job >= 0 && cycle == kill_at) begin
        bit line_read;
        line_read = 1'b0;
        foreach (job_read_line[key]) begin
          if (int'(key[63:58]) == kill_job) line_read = 1'b1;
        end
        if (scale_expect.size() != 0) kills_with_pairs_owed++;
        if (!line_read) kills_before_line++;
        job_kill[kill_job] <= 1'b1;
        kill_job = -1;
      end
      if (kill_clear) begin
        job_kill <= '0;
        kill_clear = 1'b0;
      end
    end
  end

  task automatic check_retire();
    int id;
    int job;
    id  = issued[retire_part];
    job = int'(parts[id].part.job.job);
    check(retire_if.job == JOB_W'(job), $sformatf("retire job %0d, expected %0d", retire_if.job, job
          ));
    check(parts[id].closed, $sformatf("partition %0d retired before its last record", id));
    if (in_flight[job] == 1) begin
      check(u_table_hub.outstanding(JOB_W'(job)) == 0 && u_scale_hub.outstanding(JOB_W'(job)) == 0,
            $sformatf("job %0d retired with reads outstanding", job));
    end
    in_flight[job]--;
    retire_part++;
    if (in_flight[job] == 0) begin
      foreach (job_read_line[key]) begin
        if (int'(key[63:58]) == job) begin
          job_read_line.delete(key);
        end
      end
      if (waiting[job] == 0) begin
        job_kill[job] <= 1'b0;
      end
    end
  endtask

  task automatic wait_idle();
    while (retire_part != issued.size() || to_issue.size() != 0 || part_if.valid) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    check(expected_err.size() == 0, "every expected error was reported");
    check(scale_expect.size() == 0, "every taken memory record got its scale pair");
    check(record_part == issued.size(), "every partition closed");
  endtask

  task automatic set_memory(input int latency_min, input int latency_max, input int accept_pct,
                            input int stall_pct);
    table_latency_min = latency_min;
    table_latency_max = latency_max;
    scale_latency_min = latency_min;
    scale_latency_max = latency_max;
    hub_accept_pct = accept_pct;
    hub_stall_pct = stall_pct;
  endtask

  // reset in mid-traffic, then a partition in the first cycle after it
  task automatic run_reset(input int traffic_cycles);
    job_cfg_t cfg;
    for (int j = 0; j < 6; j++) begin
      cfg = random_cfg(50 + j, 3000);
      build_tables(cfg, FAULT_NONE, 0, 1'b1);
      add_job(cfg, 1'b0);
    end
    repeat (traffic_cycles) @(posedge clk);
    @(negedge clk);
    hold_reset = 1'b1;
    repeat (3) @(negedge clk);
    check(
        !block_if.valid && !table_if.req_valid && !scale_if.req_valid && !err_if.valid &&
          !retire_if.valid,
        "no valid output during reset");
    // a grant pulse in reset is ignored by the walker
    grant_if.valid <= 1'b1;
    @(negedge clk);
    to_issue.delete();
    issued.delete();
    expected_err.delete();
    scale_expect.delete();
    job_read_line.delete();
    record_part = 0;
    record_index = 0;
    retire_part = 0;
    slot_counter = 0;
    granted = 0;
    fetch_left = 0;
    fetch_free_at.delete();
    kill_job = -1;
    for (int j = 0; j < NUM_JOBS; j++) begin
      in_flight[j] = 0;
      waiting[j]   = 0;
    end
    cfg = random_cfg(50, 500);
    build_tables(cfg, FAULT_NONE, 0, 1'b1);
    add_job(cfg, 1'b0);
    present_now = 1'b1;
    hold_reset  = 1'b0;
    @(posedge clk);
    @(negedge clk);
    check(rst_n && part_if.valid && part_if.ready,
          "partition taken in the first cycle after reset");
    present_now = 1'b0;
    wait_idle();
  endtask

  // directed fault run: one job per fault kind, and a clean job behind it
  task automatic run_faults();
    fault_e kinds[7];
    kinds = '{
        FAULT_INVALID,
        FAULT_ODD,
        FAULT_BOUNDS,
        FAULT_SCALE_K,
        FAULT_SCALE_V,
        FAULT_TABLE_READ,
        FAULT_SCALE_READ
    };
    for (int k = 0; k < 7; k++) begin
      for (int rep = 0; rep < 3; rep++) begin
        job_cfg_t cfg;
        int blocks;
        cfg = random_cfg(k * 3 + rep, 1500);
        cfg.len = $urandom_range(1500, 600);
        cfg.part_len = 16 * $urandom_range(40, 8);
        blocks = (cfg.len + 15) / 16;
        if (kinds[k] == FAULT_BOUNDS) begin
          cfg.pool_pages = POOL_PAGES_DEFAULT - 1;
        end
        build_tables(cfg, kinds[k], $urandom_range(blocks - 1), 1'b0);
        add_job(cfg, 1'b0);
      end
    end
    wait_idle();
  endtask

  // appended positions: straddling blocks, a page boundary at L - n, partitions of appended
  // positions only, contexts shorter than n, and kills while they stream
  task automatic run_bypass();
    job_cfg_t cfg;
    int lens[8];
    int qtoks[8];
    int part_lens[8];
    lens = '{1, 4, 21, 32, 333, 4100, 4098, 700};
    qtoks = '{1, 4, 3, 1, 4, 4, 4, 2};
    part_lens = '{64, 64, 16, 16, 64, 4096, 4096, 1};
    for (int k = 0; k < 8; k++) begin
      cfg = random_cfg(40 + k, 100);
      cfg.len = lens[k];
      cfg.qtok = qtoks[k];
      cfg.part_len = (part_lens[k] == 1) ? 16 * 43 + 2 : part_lens[k];
      cfg.append = 1'b1;
      build_tables(cfg, FAULT_NONE, 0, 1'b1);
      add_job(cfg, 1'b0);
    end
    wait_idle();
    for (int rep = 0; rep < 8; rep++) begin
      cfg = random_cfg(50 + rep, 100);
      cfg.len = 16 * $urandom_range(40, 4) + $urandom_range(15);
      cfg.part_len = 16;
      cfg.append = 1'b1;
      build_tables(cfg, FAULT_NONE, 0, 1'b1);
      add_job(cfg, 1'b1);
      kill_job = 50 + rep;
      kill_at  = cycle + longint'($urandom_range(400, 5));
      wait_idle();
    end
    check(bypass_records >= 9, $sformatf("bypass: %0d bypass records", bypass_records));
  endtask

  initial begin
    job_cfg_t cfg;
    void'($urandom(SEED_WALKER_MIXED));
    hold_reset = 1'b1;
    present_now = 1'b0;
    kill_job = -1;
    kill_clear = 1'b0;
    kill_at = 0;
    cycle = 0;
    passed = 0;
    failed = 0;
    record_part = 0;
    record_index = 0;
    retire_part = 0;
    slot_counter = 0;
    granted = 0;
    fetch_left = 0;
    grant_pct = 80;
    kill_watch_part = -1;
    kill_watch_delay = 0;
    kills_with_pairs_owed = 0;
    kills_before_line = 0;
    next_fault_page = FAULT_PAGE_BASE;
    sink_paced = 1'b0;
    sink_ready_pct = 70;
    err_ready_pct = 50;
    starve_watch = 1'b0;
    seen_record = 1'b0;
    starve_cycles = 0;
    kill_records = 0;
    bypass_records = 0;
    scale_entries = 0;
    for (int j = 0; j < NUM_JOBS; j++) begin
      table_limit[j] = '1;
    end
    hub_outstanding = 16;
    set_memory(50, 167, 80, 10);
    for (int j = 0; j < NUM_JOBS; j++) begin
      in_flight[j] = 0;
      waiting[j]   = 0;
    end
    repeat (5) @(posedge clk);
    @(negedge clk);
    hold_reset = 1'b0;
    repeat (2) @(posedge clk);

    // basic partitions, including a one-token context and a context ending mid-page
    cfg = random_cfg(1, 100);
    cfg.len = 1;
    cfg.qtok = 1;
    build_tables(cfg, FAULT_NONE, 0, 1'b0);
    add_job(cfg, 1'b0);
    cfg = random_cfg(2, 100);
    cfg.len = 333;
    cfg.part_len = 64;
    build_tables(cfg, FAULT_NONE, 0, 1'b0);
    add_job(cfg, 1'b0);
    cfg = random_cfg(3, 100);
    cfg.len = 4100;
    cfg.part_len = 4096;
    cfg.heads = 8;
    cfg.kv_head = 7;
    build_tables(cfg, FAULT_NONE, 0, 1'b0);
    add_job(cfg, 1'b0);
    wait_idle();
    $display("tb_walker: basic partitions done, %0d checks", passed);

    // every fault kind
    run_faults();
    $display("tb_walker: faults done, %0d checks", passed);

    run_bypass();
    $display("tb_walker: bypass done, %0d bypass records", bypass_records);

    // a rewritten block table is seen by the next job with the same id and table
    cfg = random_cfg(5, 100);
    cfg.len = 700;
    cfg.part_len = 256;
    build_tables(cfg, FAULT_NONE, 0, 1'b0);
    add_job(cfg, 1'b0);
    wait_idle();
    build_tables(cfg, FAULT_NONE, 0, 1'b1);
    add_job(cfg, 1'b0);
    cfg.job = 6;
    add_job(cfg, 1'b0);
    cfg.job = 7;
    add_job(cfg, 1'b0);
    wait_idle();
    $display("tb_walker: table reuse done, %0d checks", passed);

    // kill with reads in flight at the longest latency
    set_memory(160, 167, 100, 0);
    for (int rep = 0; rep < 8; rep++) begin
      cfg = random_cfg(10 + rep, 100);
      cfg.len = 3000;
      cfg.part_len = 512;
      build_tables(cfg, FAULT_NONE, 0, 1'b0);
      add_job(cfg, 1'b1);
      kill_job = 10 + rep;
      kill_at  = cycle + longint'($urandom_range(900, 5));
      wait_idle();
    end
    $display("tb_walker: kill done, %0d checks", passed);

    // A kill swept over the window in which taken records still wait for their scale pairs.
    // Each killed job is followed by a clean job whose pairs are checked by value.
    table_latency_min = 50;
    table_latency_max = 50;
    scale_latency_min = 167;
    scale_latency_max = 167;
    hub_accept_pct = 100;
    hub_stall_pct = 0;
    sink_ready_pct = 100;
    for (int delay = 0; delay < 320; delay += 2) begin
      cfg = random_cfg(12, 100);
      cfg.len = 128;
      cfg.part_len = 4096;
      build_tables(cfg, FAULT_NONE, 0, 1'b1);
      add_job(cfg, 1'b1);
      kill_job = 12;
      kill_at  = cycle + longint'(delay);
      cfg = random_cfg(13, 100);
      cfg.len = 128;
      cfg.part_len = 4096;
      build_tables(cfg, FAULT_NONE, 0, 1'b1);
      add_job(cfg, 1'b0);
      wait_idle();
    end
    sink_ready_pct = 70;
    $display("tb_walker: kill sweep over the pair window done, %0d kills with pairs owed",
             kills_with_pairs_owed);
    check(kills_with_pairs_owed >= 20, "kills while taken records owed their pairs");
    kills_before_line = 0;

    // A kill in each of the first cycles after a partition's release, while the long
    // partitions of three other jobs hold the walker slots and the table tags.
    set_memory(167, 167, 100, 0);
    for (int delay = 0; delay < 8; delay++) begin
      for (int j = 0; j < 3; j++) begin
        cfg = random_cfg(14 + j, 100);
        cfg.len = 8192;
        cfg.part_len = 4096;
        build_tables(cfg, FAULT_NONE, 0, 1'b1);
        add_job(cfg, 1'b0);
      end
      cfg = random_cfg(17, 100);
      cfg.len = 4196;
      cfg.part_len = 2048;
      build_tables(cfg, FAULT_NONE, 0, 1'b1);
      kill_watch_part = parts.size();
      kill_watch_delay = delay;
      kill_job = 17;
      kill_at = -1;
      add_job(cfg, 1'b1);
      cfg = random_cfg(18, 100);
      cfg.len = 300;
      cfg.part_len = 4096;
      build_tables(cfg, FAULT_NONE, 0, 1'b1);
      add_job(cfg, 1'b0);
      wait_idle();
    end
    $display("tb_walker: early kill sweep done, %0d of 8 kills before the first table line",
             kills_before_line);
    check(kills_before_line >= 4, "kills before the first table line of the partition");

    // block records keep pace with one token per cycle at the longest latency
    set_memory(167, 167, 100, 0);
    sink_paced = 1'b1;
    grant_pct = 100;
    for (int rep = 0; rep < 6; rep++) begin
      cfg = random_cfg(20 + rep, 100);
      cfg.len = (rep < 3) ? 4096 * 2 : 128;
      cfg.part_len = 4096;
      build_tables(cfg, FAULT_NONE, 0, 1'b0);
      add_job(cfg, 1'b0);
    end
    for (int rep = 0; rep < 24; rep++) begin
      cfg = random_cfg(30 + rep, 100);
      cfg.len = 128;
      cfg.part_len = 4096;
      build_tables(cfg, FAULT_NONE, 0, 1'b0);
      add_job(cfg, 1'b0);
    end
    seen_record   = 1'b0;
    starve_cycles = 0;
    starve_watch  = 1'b1;
    wait_idle();
    starve_watch = 1'b0;
    $display("tb_walker: paced run starved the sink for %0d cycles", starve_cycles);
    check(starve_cycles == 0, "block records keep pace with one token per cycle");
    sink_paced = 1'b0;
    grant_pct = 80;

    // reset under traffic, at several depths
    set_memory(50, 167, 80, 10);
    for (int rep = 0; rep < 4; rep++) begin
      run_reset($urandom_range(1200, 20));
    end
    $display("tb_walker: reset done, %0d checks", passed);

    // mixed random traffic with faults and kills
    set_memory(50, 167, 80, 10);
    for (int round = 0; round < 30; round++) begin
      for (int j = 0; j < 8; j++) begin
        int job;
        fault_e fault;
        bit killable;
        job = 32 + j;
        cfg = random_cfg(job, 2500);
        cfg.append = $urandom_range(99) < 50;
        killable = $urandom_range(99) < 20;
        fault = (killable || $urandom_range(99) < 60) ? FAULT_NONE :
            fault_e'($urandom_range(FAULT_SCALE_READ, FAULT_INVALID));
        if (fault == FAULT_BOUNDS) begin
          cfg.pool_pages = POOL_PAGES_DEFAULT - 1;
        end
        build_tables(cfg, fault, $urandom_range((cfg.len + 15) / 16 - 1), 1'b1);
        add_job(cfg, killable);
        if (killable && kill_job < 0) begin
          kill_job = job;
          kill_at  = cycle + longint'($urandom_range(1500, 1));
        end
      end
      sink_ready_pct = $urandom_range(100, 30);
      err_ready_pct  = $urandom_range(100, 20);
      hub_accept_pct = $urandom_range(100, 40);
      wait_idle();
      kill_job   = -1;
      kill_clear = 1'b1;
      error_at.delete();
      @(posedge clk);
      @(posedge clk);
    end
    $display("tb_walker: mixed traffic done, %0d partitions", issued.size());
    $display("tb_walker: fault records: %0d killed, %0d table, %0d scale, %0d read error",
             kill_records, fault_records[ST_TABLE_FAULT], fault_records[ST_SCALE_FAULT],
             fault_records[ST_READ_ERROR]);
    check(
        kill_records > 0 && fault_records[ST_TABLE_FAULT] > 0 &&
          fault_records[ST_SCALE_FAULT] > 0 && fault_records[ST_READ_ERROR] > 0,
        "every fault cause was seen");

    $display("tb_walker: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
