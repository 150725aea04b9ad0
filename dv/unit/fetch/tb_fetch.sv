// scoreboard state is kept in blocking variables of clocked processes
/* verilator lint_off BLKSEQ */
module tb_fetch;
  import bza_pkg::*;
  import tb_fetch_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 300000;
  localparam int unsigned RESET_CYCLES = 4;

  // named stimulus seeds
  localparam longint unsigned SEED_SMOKE = 64'h0000_5EED_0000_0001;
  localparam longint unsigned SEED_RANDOM_TRAFFIC = 64'h0000_5EED_0000_0002;
  localparam longint unsigned SEED_LAST_BEAT_ERROR = 64'h0000_5EED_0000_0003;
  localparam longint unsigned SEED_RANDOM_ERRORS = 64'h0000_5EED_0000_0004;
  localparam longint unsigned SEED_JOB_KILL = 64'h0000_5EED_0000_0005;
  localparam longint unsigned SEED_WALKER_FAULT = 64'h0000_5EED_0000_0006;
  localparam longint unsigned SEED_THROUGHPUT = 64'h0000_5EED_0000_0007;
  localparam longint unsigned SEED_THROUGHPUT_STALL = 64'h0000_5EED_0000_0008;
  localparam longint unsigned SEED_SHORT_JOBS = 64'h0000_5EED_0000_0009;
  localparam longint unsigned SEED_RESET = 64'h0000_5EED_0000_000A;
  localparam longint unsigned SEED_AFTER_RESET = 64'h0000_5EED_0000_000B;
  localparam longint unsigned SEED_QUEUED_POISON = 64'h0000_5EED_0000_000C;
  localparam longint unsigned SEED_HOLD = 64'h0000_5EED_0000_000D;

  // throughput floors for one token per cycle when memory keeps up, and for the 0.9 beats per
  // cycle that 10% R-channel stalls leave
  localparam real RATE_FLOOR = 0.95;
  localparam real RATE_FLOOR_STALL = 0.85;
  localparam real RATE_FLOOR_SHORT = 0.90;

  logic clk;
  logic rst_n;

  bza_block_if blocks_if ();
  bza_rd_if meta_if[NUM_META_REQ] ();
  bza_axi_rd_if axi_if[NUM_PORTS] ();
  bza_kv_if kv_if ();
  bza_retire_if retire_if ();
  bza_err_if err_if ();
  logic query_commit;
  logic drain_free;
  logic [NUM_JOBS-1:0] job_kill;
  logic [NUM_PORTS-1:0] kv_beat;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = !clk;
  end

  bza_fetch u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .blocks(blocks_if),
      .meta(meta_if),
      .port(axi_if),
      .kv(kv_if),
      .query_commit(query_commit),
      .drain_free(drain_free),
      .retire(retire_if),
      .err(err_if),
      .job_kill(job_kill),
      .kv_beat(kv_beat)
  );

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_mem
    tb_fetch_axi_mem #(
        .PORT(p)
    ) u_mem (
        .clk  (clk),
        .rst_n(rst_n),
        .axi  (axi_if[p])
    );
  end

  // progress watchdog
  localparam int unsigned STALL_LIMIT = 10000;

  logic [NUM_PORTS-1:0] r_beat;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_beat
    assign r_beat[p] = axi_if[p].rvalid && axi_if[p].rready;
  end

  logic progress;
  int unsigned stall_cycles = 0;

  assign progress = kv_if.tok_valid || retire_if.valid || (err_if.valid && err_if.ready)
      || r_beat != '0;

  always @(posedge clk) begin
    if (!rst_n || progress) stall_cycles <= 0;
    else stall_cycles <= stall_cycles + 1;
    if (stall_cycles >= STALL_LIMIT) $fatal(1, "tb_fetch: no progress for %0d cycles", STALL_LIMIT);
  end

  // metadata requesters
  int unsigned meta_target;
  int unsigned meta_valid_pct;
  int unsigned meta_ready_pct;
  int unsigned meta_narrow_pct;
  int unsigned meta_err_pct;
  longint unsigned meta_seed;
  int unsigned meta_issued[NUM_META_REQ];
  int unsigned meta_answered[NUM_META_REQ];

  for (genvar r = 0; r < NUM_META_REQ; r++) begin : g_req
    tb_fetch_meta_req #(
        .INDEX(r)
    ) u_req (
        .clk(clk),
        .rst_n(rst_n),
        .rd(meta_if[r]),
        .target(meta_target),
        .valid_pct(meta_valid_pct),
        .ready_pct(meta_ready_pct),
        .narrow_pct(meta_narrow_pct),
        .err_pct(meta_err_pct),
        .seed(meta_seed),
        .epoch(mem_epoch),
        .issued(meta_issued[r]),
        .answered(meta_answered[r])
    );
  end

  // one partition as the scheduler and walker would present it (Verilator misses the uses of
  // its members in the module's functions)
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */
  class part_c;
    int unsigned uid;
    int unsigned job;
    int unsigned fslot;
    int unsigned first;
    int unsigned tokens;
    int unsigned qtok;
    int unsigned mask_base;
    int fault_block;
    int kill_at;
    bit walker_stops;
    int err_token;
    logic [ADDR_W-1:0] err_addr;
    int unsigned blk_pos[$];
    int unsigned blk_tokens[$];
    logic [FP32_W-1:0] blk_k_scale[$];
    logic [FP32_W-1:0] blk_v_scale[$];
    int unsigned clean_tokens;
    bit started;
    int unsigned accepted;
    int unsigned tok_seen;
    bit ended;
    bit killed;
    bit kill_raised;
    bit err_reported;

    function new(input int unsigned uid_in, input int unsigned fslot_in,
                 input int unsigned first_in, input int unsigned tokens_in,
                 input random_source rng);
      int unsigned pos;
      int unsigned count;
      uid = uid_in;
      job = uid_in % NUM_JOBS;
      fslot = fslot_in;
      first = first_in;
      tokens = tokens_in;
      qtok = rng.range(1, MAX_QTOK);
      mask_base = rng.range(0, 200000);
      fault_block = -1;
      kill_at = -1;
      walker_stops = 1'b0;
      err_token = -1;
      err_addr = '0;
      pos = first;
      while (pos < first + tokens) begin
        count = PAGE_TOKENS - pos % PAGE_TOKENS;
        if (count > first + tokens - pos) begin
          count = first + tokens - pos;
        end
        blk_pos.push_back(pos);
        blk_tokens.push_back(count);
        blk_k_scale.push_back(32'(rng.next()));
        blk_v_scale.push_back(32'(rng.next()));
        pos += count;
      end
      clean_tokens = tokens;
    endfunction

    function automatic int unsigned blocks();
      return blk_pos.size();
    endfunction

    function automatic int unsigned block_of(input int unsigned index);
      return (first + index) / PAGE_TOKENS - first / PAGE_TOKENS;
    endfunction

    function automatic int unsigned tokens_before(input int unsigned block);
      int unsigned sum = 0;
      for (int unsigned b = 0; b < block; b++) begin
        sum += blk_tokens[b];
      end
      return sum;
    endfunction

    function automatic bit must_kill();
      return fault_block >= 0 || err_token >= 0 || kill_at == 0;
    endfunction

    function automatic bit may_kill();
      return must_kill() || kill_at > 0;
    endfunction
  endclass
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

  typedef struct {
    longint unsigned due;
    logic [TOKEN_BITS-1:0] data;
  } v_expect_t;

  part_c plans[$];
  int unsigned drive_index;
  int unsigned token_index;
  int unsigned retire_index;
  int unsigned next_uid;
  int unsigned next_fslot;
  bit fslot_busy[FETCH_SLOTS];
  longint unsigned cycle;
  int unsigned reset_left;
  bit just_released;
  random_source rng;

  // scenario knobs
  int unsigned block_valid_pct;
  int unsigned commit_pct;
  int unsigned free_delay_max;
  int unsigned v_delay;
  int unsigned err_ready_pct;
  int unsigned react_pct;

  // block driver
  logic block_valid_q;
  block_t block_q;
  int unsigned stripe;

  // compute side
  v_expect_t pulls[$];
  v_expect_t v_checks[$];
  longint unsigned frees_due[$];
  int unsigned parts_started;
  int unsigned commits_sent;
  int unsigned firsts_seen;
  int unsigned lasts_seen;
  int unsigned frees_sent;
  int unsigned kills_seen;
  logic v_req_q;
  logic err_ready_q;
  longint unsigned kv_beat_pulses;
  int unsigned queued_drops;
  longint unsigned first_token_cycle;
  longint unsigned last_token_cycle;
  longint unsigned scenario_tokens;

  assign blocks_if.valid = block_valid_q;
  assign blocks_if.block = block_q;
  assign kv_if.v_req = v_req_q;
  assign err_if.ready = err_ready_q;

  function automatic void raise_kill(input part_c p);
    job_kill[p.job] <= 1'b1;
    p.kill_raised = 1'b1;
    if (!poison_time.exists(p.uid)) begin
      poison_time[p.uid] = $time;
    end
  endfunction

  // scoreboard state that a reset clears, in step with the design
  function automatic void clear_state();
    plans.delete();
    pulls.delete();
    v_checks.delete();
    frees_due.delete();
    drive_index  = 0;
    token_index  = 0;
    retire_index = 0;
    for (int f = 0; f < FETCH_SLOTS; f++) begin
      fslot_busy[f] = 1'b0;
    end
    stripe = 0;
    parts_started = 0;
    commits_sent = 0;
    firsts_seen = 0;
    lasts_seen = 0;
    frees_sent = 0;
  endfunction

  // next block record of the partition being driven
  function automatic void present_block(input part_c p);
    block_t b;
    int unsigned index;
    int unsigned offset;
    index = p.accepted;
    b = '0;
    b.job = JOB_W'(p.job);
    b.fslot = FSLOT_W'(p.fslot);
    b.qtok = QTOK_W'(p.qtok);
    b.mask_base = LEN_W'(p.mask_base);
    if (int'(index) == p.fault_block || (p.walker_stops && job_kill[p.job])) begin
      b.pos = '0;
      b.k_addr = 64'hDEAD_0000_0000_0000;
      b.v_addr = 64'hDEAD_0000_0000_0000;
      b.fault = 1'b1;
      b.last = 1'b1;
    end else begin
      offset = p.blk_pos[index] % PAGE_TOKENS;
      b.pos = POS_W'(p.blk_pos[index]);
      b.offset = 4'(offset);
      b.tokens = 5'(p.blk_tokens[index]);
      b.k_addr = page_addr(p.uid, index, 1'b0) + ADDR_W'(TOKEN_BYTES * offset);
      b.v_addr = page_addr(p.uid, index, 1'b1) + ADDR_W'(TOKEN_BYTES * offset);
      b.k_scale = p.blk_k_scale[index];
      b.v_scale = p.blk_v_scale[index];
      b.last = index == p.blocks() - 1;
    end
    block_q <= b;
    block_valid_q <= 1'b1;
  endfunction

  function automatic void drive_blocks();
    part_c p;
    bit busy;
    busy = block_valid_q;

    // record accepted by the design in the cycle that just ended
    if (block_valid_q && blocks_if.ready) begin
      p = plans[drive_index];
      if (!block_q.fault) begin
        kv_burst_t e;
        e.len = 2 * int'(block_q.tokens);
        e.uid = p.uid;
        e.issued = 1'b0;
        e.port = 2 * (stripe % 2);
        kv_bursts[block_q.k_addr] = e;
        e.port = 2 * (stripe % 2) + 1;
        kv_bursts[block_q.v_addr] = e;
      end
      if (block_q.fault && !poison_time.exists(p.uid)) begin
        poison_time[p.uid] = $time - 64'(CLOCK_PERIOD);
      end
      stripe++;
      p.accepted++;
      if (block_q.last) begin
        drive_index++;
      end
      block_valid_q <= 1'b0;
      busy = 1'b0;
    end

    if (!busy && drive_index < plans.size()) begin
      p = plans[drive_index];
      if (!p.started && !fslot_busy[p.fslot]) begin
        p.started = 1'b1;
        fslot_busy[p.fslot] = 1'b1;
        parts_started++;
        if (p.kill_at == 0) begin
          raise_kill(p);
        end
      end
      if (p.started && rng.pct(block_valid_pct)) begin
        present_block(p);
      end
    end
  endfunction

  function automatic void on_token();
    part_c p;
    int unsigned index;
    int unsigned block;
    int unsigned pos;
    token_t t;
    t = kv_if.tok;
    if (token_index >= plans.size()) begin
      check(1'b0, "token with no partition outstanding");
      return;
    end
    p = plans[token_index];
    index = p.tok_seen;
    if (first_token_cycle == 0) begin
      first_token_cycle = cycle;
    end
    last_token_cycle = cycle;
    check(t.job == JOB_W'(p.job), $sformatf("partition %0d: token job %0d", p.uid, t.job));
    check(t.first == (index == 0), $sformatf(
          "partition %0d token %0d: first %0d", p.uid, index, t.first));
    if (t.kill) begin
      check(p.may_kill(), $sformatf("partition %0d: kill token without a cause", p.uid));
      check(t.last, $sformatf("partition %0d: kill token without last", p.uid));
      if (p.err_token >= 0) begin
        check(int'(index) <= p.err_token, $sformatf(
              "partition %0d: token %0d sent past the error at %0d", p.uid, index, p.err_token));
      end
      check(index <= p.clean_tokens, $sformatf("partition %0d: kill after the fault", p.uid));
      p.killed = 1'b1;
      kills_seen++;
    end else begin
      scenario_tokens++;
      pos   = p.first + index;
      block = p.block_of(index);
      check(index < p.clean_tokens, $sformatf(
            "partition %0d: token %0d beyond %0d clean tokens", p.uid, index, p.clean_tokens));
      if (p.err_token >= 0) begin
        check(int'(index) < p.err_token, $sformatf(
              "partition %0d: token %0d sent with an error beat", p.uid, index));
      end
      if (index >= p.clean_tokens) begin
        return;
      end
      check(t.pos == POS_W'(pos), $sformatf(
            "partition %0d: pos %0d, expected %0d", p.uid, t.pos, pos));
      check(t.mask_base == LEN_W'(p.mask_base) && t.qtok == QTOK_W'(p.qtok), $sformatf(
            "partition %0d: mask_base or qtok", p.uid));
      check(t.k_scale == p.blk_k_scale[block] && t.v_scale == p.blk_v_scale[block], $sformatf(
            "partition %0d token %0d: scales", p.uid, index));
      check(t.last == (index == p.tokens - 1), $sformatf(
            "partition %0d token %0d: last %0d", p.uid, index, t.last));
      if (t.last) begin
        check(!p.must_kill(), $sformatf("partition %0d: completed although poisoned", p.uid));
      end
      check(kv_if.k_data == token_data(token_addr(p.uid, block, 1'b0, pos)), $sformatf(
            "partition %0d token %0d: K data", p.uid, index));
      pulls.push_back('{due: cycle - 1 + 64'(v_delay),
                      data: token_data(token_addr(p.uid, block, 1'b1, pos))});
      p.tok_seen++;
      if (p.kill_at > 0 && p.tok_seen == p.kill_at) begin
        raise_kill(p);
      end
    end

    // credits as the compute path grants them
    if (t.first) begin
      firsts_seen++;
      check(firsts_seen <= commits_sent, "first token without a query credit");
    end
    if (t.last) begin
      lasts_seen++;
      check(lasts_seen <= frees_sent + 1, "last token without a drain credit");
      frees_due.push_back(cycle + 64'(rng.range(1, free_delay_max)));
      p.ended = 1'b1;
      token_index++;
    end
  endfunction

  function automatic void on_retire();
    part_c p;
    if (retire_index >= plans.size()) begin
      check(1'b0, "retire with no partition outstanding");
      return;
    end
    p = plans[retire_index];
    check(retire_if.job == JOB_W'(p.job), $sformatf(
          "partition %0d: retire job %0d", p.uid, retire_if.job));
    check(p.ended, $sformatf("partition %0d: retired before its last token", p.uid));
    check(!kv_open.exists(p.uid) || kv_open[p.uid] == 0, $sformatf(
          "partition %0d: retired with bursts in flight", p.uid));
    if (!p.killed) begin
      check(kv_issued.exists(p.uid) && kv_issued[p.uid] == 2 * p.blocks(), $sformatf(
            "partition %0d: every line read exactly once", p.uid));
    end
    if (p.err_token >= 0) begin
      check(p.err_reported, $sformatf("partition %0d: read error not reported", p.uid));
    end
    if (p.kill_raised) begin
      job_kill[p.job] <= 1'b0;
    end
    fslot_busy[p.fslot] = 1'b0;
    retire_index++;
  endfunction

  function automatic void on_error();
    bit found;
    found = 1'b0;
    check(err_if.status == ST_READ_ERROR, $sformatf("error status %0h", err_if.status));
    for (int unsigned i = retire_index; i < plans.size() && i <= drive_index; i++) begin
      if (plans[i].job == int'(err_if.job) && plans[i].err_token >= 0 && !plans[i].err_reported)
      begin
        found = 1'b1;
        check(err_if.addr == plans[i].err_addr, $sformatf(
              "partition %0d: error address %h, expected %h",
              plans[i].uid,
              err_if.addr,
              plans[i].err_addr
              ));
        plans[i].err_reported = 1'b1;
        if (rng.pct(react_pct) && !plans[i].kill_raised) begin
          raise_kill(plans[i]);
        end
      end
    end
    check(found, $sformatf("unexpected read error for job %0d", err_if.job));
  endfunction

  function automatic void drive_compute();
    v_req_q <= 1'b0;
    if (pulls.size() != 0 && pulls[0].due <= cycle) begin
      v_expect_t v;
      v = pulls.pop_front();
      check(v.due == cycle, "V pull fell behind its fixed delay");
      v_req_q <= 1'b1;
      v.due = cycle + 64'(V_PULL_LATENCY) + 1;
      v_checks.push_back(v);
    end
    query_commit <= 1'b0;
    if (commits_sent < parts_started && commits_sent < firsts_seen + 2 && rng.pct(commit_pct)) begin
      query_commit <= 1'b1;
      commits_sent++;
    end
    drain_free <= 1'b0;
    if (frees_due.size() != 0 && frees_due[0] <= cycle) begin
      void'(frees_due.pop_front());
      drain_free <= 1'b1;
      frees_sent++;
    end
    err_ready_q <= rng.pct(err_ready_pct);
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (reset_left != 0) begin
      reset_left--;
      block_valid_q <= 1'b0;
      v_req_q <= 1'b0;
      err_ready_q <= 1'b0;
      query_commit <= 1'b0;
      drain_free <= 1'b0;
      job_kill <= '0;
      if (reset_left == 0) begin
        // the first cycle after reset already carries traffic
        rst_n <= 1'b1;
        drive_blocks();
        drive_compute();
        just_released = plans.size() != 0;
      end
    end else begin
      if (just_released) begin
        check(block_valid_q && blocks_if.ready,
              "no block record accepted in the first cycle after reset");
        just_released = 1'b0;
      end
      if (kv_if.tok_valid) begin
        on_token();
      end
      if (v_checks.size() != 0 && v_checks[0].due == cycle) begin
        v_expect_t v;
        v = v_checks.pop_front();
        check(kv_if.v_data == v.data, "V data at V_PULL_LATENCY after the pull");
      end
      if (retire_if.valid) begin
        on_retire();
      end
      if (err_if.valid && err_if.ready) begin
        on_error();
      end
      kv_beat_pulses += longint'($countones(kv_beat));
      queued_drops += $countones(u_dut.u_issue.drop_valid);
      drive_blocks();
      drive_compute();
    end
  end

  // partition plans
  function automatic part_c new_part(input int unsigned first, input int unsigned tokens);
    part_c p;
    p = new(next_uid, next_fslot, first, tokens, rng);
    next_uid++;
    next_fslot = (next_fslot + 1) % FETCH_SLOTS;
    plans.push_back(p);
    return p;
  endfunction

  function automatic void inject_error(input part_c p, input int unsigned block, input bit is_v,
                                       input int unsigned beat, input logic [1:0] resp);
    logic [ADDR_W-1:0] addr;
    addr = token_addr(p.uid, block, is_v, p.blk_pos[block]);
    err_beat[addr] = int'(beat);
    err_resp[addr] = resp;
    p.err_addr = addr;
    p.err_token = int'(p.tokens_before(block) + beat / 2);
  endfunction

  function automatic void add_random_parts(
      input int unsigned count, input int unsigned max_tokens, input int unsigned fault_pct,
      input int unsigned kill_pct, input int unsigned error_pct);
    part_c p;
    int unsigned kind;
    int unsigned block;
    for (int unsigned i = 0; i < count; i++) begin
      p = new_part(rng.range(0, 100000), rng.range(1, max_tokens));
      kind = rng.range(0, 99);
      if (kind < fault_pct) begin
        p.fault_block  = int'(rng.range(0, p.blocks() - 1));
        p.clean_tokens = p.tokens_before(p.fault_block);
      end else if (kind < fault_pct + kill_pct) begin
        p.kill_at = int'(rng.range(0, p.tokens - 1));
        p.walker_stops = rng.pct(50);
      end else if (kind < fault_pct + kill_pct + error_pct) begin
        block = rng.range(0, p.blocks() - 1);
        p.walker_stops = rng.pct(50);
        inject_error(p, block, rng.pct(50), rng.range(0, 2 * p.blk_tokens[block] - 1), rng.pct(50
                     ) ? RESP_SLVERR : RESP_DECERR);
      end
    end
  endfunction

  function automatic void configure(input longint unsigned seed);
    rng = new(seed, 0);
    mem_seed = seed;
    meta_seed = seed;
    mem_epoch++;
    clear_tracking();
    mem_lat_min = 10;
    mem_lat_max = 60;
    mem_stall_pct = 0;
    mem_arready_pct = 100;
    mem_exokay_pct = 0;
    mem_interleave = 1'b0;
    meta_target = 0;
    meta_valid_pct = 30;
    meta_ready_pct = 80;
    meta_narrow_pct = 30;
    meta_err_pct = 0;
    block_valid_pct = 100;
    commit_pct = 100;
    free_delay_max = 4;
    v_delay = 20;
    err_ready_pct = 100;
    react_pct = 0;
    kills_seen = 0;
    kv_beat_pulses = 0;
    queued_drops = 0;
    first_token_cycle = 0;
    last_token_cycle = 0;
    scenario_tokens = 0;
    plans.delete();
    drive_index  = 0;
    token_index  = 0;
    retire_index = 0;
  endfunction

  function automatic bit meta_done();
    for (int r = 0; r < NUM_META_REQ; r++) begin
      if (meta_issued[r] < meta_target || meta_answered[r] != meta_issued[r]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit settled();
    return retire_index == plans.size() && pulls.size() == 0 && v_checks.size() == 0
        && frees_due.size() == 0 && meta_done();
  endfunction

  task automatic wait_settled(input string name);
    longint unsigned start;
    start = cycle;
    while (!settled()) begin
      @(negedge clk);
      if (cycle - start > 64'(WATCHDOG_CYCLES)) begin
        $fatal(1, "tb_fetch: %s stalled (watchdog after %0d cycles, %0d of %0d retired)", name,
               WATCHDOG_CYCLES, retire_index, plans.size());
      end
    end
    repeat (8) @(negedge clk);
  endtask

  // every slot and credit is back once traffic has drained
  task automatic check_idle(input string name);
    check(
        u_dut.g_port[0].u_reorder.used == 0 && u_dut.g_port[1].u_reorder.used == 0
          && u_dut.g_port[2].u_reorder.used == 0 && u_dut.g_port[3].u_reorder.used == 0,
        $sformatf("%s: reorder slots still held", name));
    for (int p = 0; p < NUM_PORTS; p++) begin
      check(u_dut.u_hub.slot_busy_q[p] == '0, $sformatf("%s: metadata slot still held", name));
    end
    check(u_dut.u_issue.active_q == '0, $sformatf("%s: fetch slot still active", name));
    check(u_dut.u_merge.drain_credit_q == 1 && u_dut.u_merge.query_credit_q == 0, $sformatf(
          "%s: credits not returned", name));
    check(kv_beat_pulses == kv_beats_sent, $sformatf(
          "%s: kv_beat pulses %0d, KV beats %0d", name, kv_beat_pulses, kv_beats_sent));
    for (int unsigned i = 0; i < plans.size(); i++) begin
      check(plans[i].ended, $sformatf("%s: partition %0d never ended", name, plans[i].uid));
    end
    // every requester's bursts are spread over the ports
    if (meta_target >= 20) begin
      for (int r = 0; r < NUM_META_REQ; r++) begin
        int unsigned total;
        total = 0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          total += meta_spread[r][p];
        end
        for (int p = 0; p < NUM_PORTS; p++) begin
          check(2 * meta_spread[r][p] <= total, $sformatf(
                "%s: requester %0d put %0d of %0d bursts on port %0d",
                name,
                r,
                meta_spread[r][p],
                total,
                p
                ));
        end
      end
    end
  endtask

  task automatic report(input string name);
    $display("tb_fetch: %-18s %4d partitions, %6d tokens, %3d kill tokens", name, plans.size(),
             scenario_tokens, kills_seen);
    $display("tb_fetch: %-18s peak bursts per port %0d/%0d/%0d/%0d, metadata %0d/%0d/%0d/%0d",
             name, port_peak[0], port_peak[1], port_peak[2], port_peak[3], meta_peak[0],
             meta_peak[1], meta_peak[2], meta_peak[3]);
  endtask

  function automatic real token_rate();
    return real'(scenario_tokens) / real'(last_token_cycle - first_token_cycle + 1);
  endfunction

  task automatic finish_scenario(input string name);
    wait_settled(name);
    check_idle(name);
    report(name);
  endtask

  // scenarios
  task automatic run_smoke();
    configure(SEED_SMOKE);
    void'(new_part(0, 16));
    void'(new_part(5, 3));
    void'(new_part(16, 1));
    void'(new_part(37, 100));
    void'(new_part(1000, 64));
    void'(new_part(15, 2));
    meta_target = 24;
    meta_valid_pct = 5;
    finish_scenario("smoke");
  endtask

  task automatic run_random_traffic();
    configure(SEED_RANDOM_TRAFFIC);
    mem_lat_min = 20;
    mem_lat_max = 167;
    mem_stall_pct = 10;
    mem_arready_pct = 70;
    mem_exokay_pct = 5;
    mem_interleave = 1'b1;
    meta_target = 40;
    meta_ready_pct = 70;
    meta_err_pct = 10;
    block_valid_pct = 60;
    commit_pct = 30;
    free_delay_max = 60;
    v_delay = 3;
    add_random_parts(160, 300, 0, 0, 0);
    finish_scenario("random traffic");
  endtask

  // an error on the very last beat of a partition, then a clean partition behind it
  task automatic run_last_beat_error();
    part_c p;
    configure(SEED_LAST_BEAT_ERROR);
    mem_interleave = 1'b1;
    err_ready_pct  = 50;
    void'(new_part(0, 48));
    p = new_part(100, 40);
    inject_error(p, p.blocks() - 1, 1'b1, 2 * p.blk_tokens[p.blocks()-1] - 1, RESP_SLVERR);
    void'(new_part(200, 33));
    p = new_part(300, 17);
    inject_error(p, p.blocks() - 1, 1'b0, 2 * p.blk_tokens[p.blocks()-1] - 1, RESP_DECERR);
    void'(new_part(400, 20));
    p = new_part(500, 1);
    inject_error(p, 0, 1'b1, 1, RESP_SLVERR);
    void'(new_part(600, 16));
    finish_scenario("last-beat error");
  endtask

  task automatic run_random_errors();
    configure(SEED_RANDOM_ERRORS);
    mem_lat_min = 10;
    mem_lat_max = 120;
    mem_stall_pct = 10;
    mem_arready_pct = 80;
    mem_interleave = 1'b1;
    meta_target = 20;
    meta_err_pct = 30;
    err_ready_pct = 40;
    react_pct = 50;
    commit_pct = 50;
    free_delay_max = 30;
    v_delay = 8;
    add_random_parts(120, 200, 0, 0, 30);
    finish_scenario("random errors");
  endtask

  task automatic run_job_kill();
    configure(SEED_JOB_KILL);
    mem_lat_min = 30;
    mem_lat_max = 150;
    mem_arready_pct = 50;
    meta_target = 150;
    meta_valid_pct = 100;
    mem_interleave = 1'b1;
    block_valid_pct = 70;
    v_delay = 5;
    add_random_parts(80, 250, 0, 60, 0);
    finish_scenario("job kill");
    check(kills_seen > 20, $sformatf("job kill: only %0d kill tokens", kills_seen));
  endtask

  // a slow address channel keeps bursts queued when their partition is poisoned
  task automatic run_queued_poison();
    configure(SEED_QUEUED_POISON);
    mem_lat_min = 20;
    mem_lat_max = 80;
    mem_arready_pct = 5;
    mem_interleave = 1'b1;
    meta_target = 60;
    meta_valid_pct = 100;
    meta_err_pct = 10;
    err_ready_pct = 70;
    react_pct = 50;
    v_delay = 12;
    add_random_parts(80, 200, 10, 40, 30);
    finish_scenario("queued poison");
    check(queued_drops > 20, $sformatf("queued poison: only %0d queued bursts dropped", queued_drops
          ));
  endtask

  // the hub's hold input is tied off in the fetch unit, so it is forced here. A held scale read
  // must stall only its own requester, and a source read, which is never checked, is never held.
  task automatic run_hold();
    int unsigned held_before;
    int unsigned others_before[NUM_META_REQ];
    configure(SEED_HOLD);
    meta_target = 40;
    meta_valid_pct = 50;
    add_random_parts(10, 100, 0, 0, 0);
    repeat (300) @(negedge clk);
    force u_dut.u_hub.hold = NUM_META_REQ'((1 << META_REQ_SCALE) | (1 << META_REQ_SOURCE));
    repeat (400) @(negedge clk);
    held_before = meta_answered[META_REQ_SCALE];
    for (int r = 0; r < NUM_META_REQ; r++) begin
      others_before[r] = meta_answered[r];
    end
    repeat (1500) @(negedge clk);
    check(meta_answered[META_REQ_SCALE] == held_before, "hold: held requester still answered");
    for (int r = 0; r < NUM_META_REQ; r++) begin
      if (r != META_REQ_SCALE) begin
        check(meta_answered[r] > others_before[r] || meta_answered[r] == meta_target, $sformatf(
              "hold: requester %0d stalled by another requester's hold", r));
      end
    end
    release u_dut.u_hub.hold;
    finish_scenario("hold");
  endtask

  task automatic run_walker_fault();
    configure(SEED_WALKER_FAULT);
    mem_interleave = 1'b1;
    v_delay = 1;
    add_random_parts(80, 120, 50, 0, 0);
    finish_scenario("walker fault");
  endtask

  task automatic run_throughput(input string name, input longint unsigned seed,
                                input int unsigned parts, input int unsigned tokens,
                                input int unsigned stall, input real floor);
    real rate;
    configure(seed);
    mem_lat_min = 50;
    mem_lat_max = 167;
    mem_stall_pct = stall;
    // bursts come back whole, in the order in which their latencies expire
    mem_interleave = 1'b0;
    free_delay_max = 2;
    v_delay = 20;
    for (int unsigned i = 0; i < parts; i++) begin
      void'(new_part(PAGE_TOKENS * rng.range(0, 1000), tokens));
    end
    finish_scenario(name);
    rate = token_rate();
    $display("tb_fetch: %-18s %.3f tokens per cycle (floor %.2f)", name, rate, floor);
    check(rate >= floor, $sformatf("%s: %.3f tokens per cycle", name, rate));
  endtask

  // reset in mid-traffic, then traffic from the first cycle after reset
  task automatic run_reset();
    configure(SEED_RESET);
    mem_lat_min = 20;
    mem_lat_max = 100;
    mem_interleave = 1'b1;
    meta_target = 1000;
    add_random_parts(40, 200, 0, 0, 0);
    repeat (1500) @(negedge clk);
    check(retire_index < plans.size(), "reset: traffic already drained before the reset");
    rst_n = 1'b0;
    reset_left = RESET_CYCLES;
    clear_state();
    configure(SEED_AFTER_RESET);
    meta_target = 6;
    add_random_parts(12, 60, 0, 0, 0);
    finish_scenario("after reset");
  endtask

  initial begin
    checks_passed = 0;
    checks_failed = 0;
    next_uid = 1;
    next_fslot = 0;
    cycle = 0;
    rst_n = 1'b0;
    configure(SEED_SMOKE);
    clear_state();
    reset_left = RESET_CYCLES;
    wait (rst_n === 1'b1);
    @(negedge clk);

    run_smoke();
    run_random_traffic();
    run_last_beat_error();
    run_random_errors();
    run_job_kill();
    run_walker_fault();
    run_queued_poison();
    run_hold();
    run_throughput("throughput", SEED_THROUGHPUT, 8, 2048, 0, RATE_FLOOR);
    run_throughput("throughput stalled", SEED_THROUGHPUT_STALL, 8, 2048, 10, RATE_FLOOR_STALL);
    run_throughput("short partitions", SEED_SHORT_JOBS, 64, 128, 0, RATE_FLOOR_SHORT);
    run_reset();

    $display("tb_fetch: %0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed != 0) begin
      $fatal(1, "tb_fetch: %0d checks failed", checks_failed);
    end
    $finish;
  end

endmodule
/* verilator lint_on BLKSEQ */
