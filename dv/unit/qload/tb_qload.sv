// testbench processes keep their bookkeeping in blocking assignments
/* verilator lint_off BLKSEQ */
module tb_qload #(
    parameter int unsigned ROWS = bza_pkg::MAX_ROWS
);
  import bza_pkg::*;
  import tb_qload_mem_pkg::*;

  localparam int unsigned SEED_QLOAD_MIXED = 32'h514C_4F44;
  localparam int unsigned ROW_BEATS = Q_ROW_BYTES / BEAT_BYTES;
  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam logic [511:0] POISON = {16{32'hDEAD_BEEF}};

  typedef enum int {
    QFAULT_NONE,
    QFAULT_INVALID,
    QFAULT_READ
  } qfault_e;

  typedef struct {
    part_t part;
    int beats;
    qfault_e fault;
    bit killable;
    bit committed;
  } part_info_t;

  logic clk;
  bit rst_n;
  bit hold_reset;
  logic [NUM_JOBS-1:0] job_kill;

  bza_part_if part_if ();
  bza_rd_if query_rd_if ();
  bza_query_if #(.ROWS(ROWS)) query_if ();
  bza_retire_if retire_if ();
  bza_err_if err_if ();

  int latency_min;
  int latency_max;
  int hub_outstanding;
  int hub_accept_pct;
  int hub_stall_pct;

  bza_qload #(
      .ROWS(ROWS)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .part    (part_if),
      .query_rd(query_rd_if),
      .query   (query_if),
      .retire  (retire_if),
      .err     (err_if),
      .job_kill(job_kill)
  );

  tb_qload_hub u_hub (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd             (query_rd_if),
      .latency_min    (latency_min),
      .latency_max    (latency_max),
      .max_outstanding(hub_outstanding),
      .accept_pct     (hub_accept_pct),
      .stall_pct      (hub_stall_pct)
  );

  // scoreboard state
  part_info_t parts[$];
  int to_issue[$];
  int issued[$];
  int commit_part;
  int retire_part;
  int in_flight[NUM_JOBS];
  int waiting[NUM_JOBS];
  qfault_e job_fault[NUM_JOBS];
  int job_reports[NUM_JOBS];
  longint kill_since[NUM_JOBS];
  int passed;
  int failed;
  longint cycle;

  // shadow set model
  logic [511:0] shadow[ROWS*ROW_BEATS];
  int hold_cycles;
  int hold_left;
  longint free_since;
  bit pace_watch;
  int pace_worst;

  // kill schedule
  int kill_job;
  longint kill_at;
  bit kill_clear;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("tb_qload: FAIL at cycle %0d: %s", cycle, what);
      $fatal(1, "tb_qload: check failed");
    end
  endtask

  // pre-scale factor: RNE to 32 bits of the scale significand times log2(e) * 2^31
  function automatic factor_t expected_factor(input logic [30:0] scale);
    logic [63:0] product;
    logic [63:0] sig;
    logic [63:0] rest;
    logic [63:0] half;
    int length;
    int shift;
    factor_t result;
    product = 64'({1'b1, scale[22:0]}) * 64'(32'hB8AA_3B29);
    length  = 0;
    for (int b = 0; b < 64; b++) begin
      if (product[b]) begin
        length = b + 1;
      end
    end
    shift = length - 32;
    sig   = product >> shift;
    rest  = product & ((64'd1 << shift) - 1);
    half  = 64'd1 << (shift - 1);
    if (rest > half || (rest == half && sig[0])) begin
      sig++;
    end
    result.exp = EXP_W'(int'(scale[30:23]) - 150 - 31 + shift);
    if (sig == 64'h1_0000_0000) begin
      sig = 64'h8000_0000;
      result.exp = result.exp + 1;
    end
    result.sig = sig[31:0];
    return result;
  endfunction

  // real-valued cross-check of the factor, to one part in 2^31
  function automatic bit factor_close(input logic [30:0] scale, input factor_t factor);
    real want;
    real got;
    want = (1.0 + real'(scale[22:0]) / 8388608.0) * (2.0 ** real'(int'(scale[30:23]) - 127)) *
        1.4426950408889634;
    got = real'(factor.sig) * (2.0 ** real'(factor.exp));
    return (got - want) / want < 4.7e-10 && (want - got) / want < 4.7e-10;
  endfunction

  function automatic logic [15:0] random_bf16(input bit allow_zero);
    logic [7:0] exponent;
    exponent = 8'($urandom_range(140, 110));
    if (allow_zero && $urandom_range(15) == 0) begin
      exponent = 8'h00;
    end
    return {1'($urandom), exponent, 7'($urandom)};
  endfunction

  function automatic logic [31:0] random_scale();
    return {1'b0, 8'($urandom_range(254, 1)), 23'($urandom)};
  endfunction

  // Q block of a job and its partitions
  function automatic void add_job(input logic [JOB_W-1:0] job, input int qtok, input int partitions,
                                  input logic [63:0] query_ptr, input logic [31:0] scale,
                                  input qfault_e fault, input bit killable);
    int rows;
    int bad_beat;
    rows = (8 * qtok > ROWS) ? ROWS : 8 * qtok;
    bad_beat = $urandom_range(rows * ROW_BEATS - 1);
    for (int b = 0; b < rows * ROW_BEATS; b++) begin
      logic [511:0] data;
      for (int lane = 0; lane < 32; lane++) begin
        data[16*lane+:16] = random_bf16(1'b1);
      end
      if (fault == QFAULT_INVALID && b == bad_beat) begin
        data[16*$urandom_range(31)+:16] = {1'($urandom), 8'hFF, 7'($urandom)};
      end
      mem[query_ptr+64'(64*b)] = data;
    end
    if (fault == QFAULT_READ) begin
      error_at[query_ptr+64'(64*bad_beat)] = 1'b1;
    end
    job_fault[job]   = fault;
    job_reports[job] = 0;
    for (int k = 0; k < partitions; k++) begin
      part_info_t info;
      info.part = '0;
      info.part.fslot = FSLOT_W'(parts.size() % FETCH_SLOTS);
      info.part.index = PART_IDX_W'(k);
      info.part.count = PART_CNT_W'(partitions);
      info.part.last = k == partitions - 1;
      info.part.job.job = job;
      info.part.job.qtok = QTOK_W'(qtok);
      info.part.job.query_ptr = query_ptr;
      info.part.job.cfg.softmax_scale = scale;
      info.beats = rows * ROW_BEATS;
      info.fault = fault;
      info.killable = killable;
      info.committed = 1'b0;
      to_issue.push_back(parts.size());
      waiting[job]++;
      parts.push_back(info);
    end
  endfunction

  function automatic logic [63:0] random_query_ptr(input logic [JOB_W-1:0] job);
    // 64-byte aligned only, so that bursts meet 4 KB boundaries
    return {20'h00051, job, 32'($urandom), 6'b0};
  endfunction

  // clock and cycle count
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("tb_qload: watchdog expired");
      $fatal(1, "tb_qload: watchdog");
    end
  end

  // progress watchdog
  localparam int unsigned STALL_LIMIT = 10000;

  logic progress;
  int unsigned stall_cycles = 0;

  assign progress = (part_if.valid && part_if.ready)
      || (query_rd_if.rsp_valid && query_rd_if.rsp_ready) || query_if.commit || retire_if.valid
      || (err_if.valid && err_if.ready);

  always @(posedge clk) begin
    if (!rst_n || progress) stall_cycles <= 0;
    else stall_cycles <= stall_cycles + 1;
    if (stall_cycles >= STALL_LIMIT) $fatal(1, "tb_qload: no progress for %0d cycles", STALL_LIMIT);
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
      end
      while (to_issue.size() != 0 && job_kill[parts[to_issue[0]].part.job.job] &&
             !(part_if.valid && !part_if.ready)) begin
        waiting[parts[to_issue[0]].part.job.job]--;
        void'(to_issue.pop_front());
      end
      if (part_if.valid && !part_if.ready) begin
        part_if.valid <= 1'b1;
      end else if (to_issue.size() != 0) begin
        part_if.valid <= 1'b1;
        part_if.part  <= parts[to_issue[0]].part;
      end else begin
        part_if.valid <= 1'b0;
      end
    end
  end

  // shadow set: writes, commit checks and the swap after the partition's compute time
  always @(posedge clk) begin
    if (!rst_n) begin
      query_if.shadow_free <= 1'b1;
      hold_left  = 0;
      free_since = 0;
      for (int b = 0; b < ROWS * ROW_BEATS; b++) begin
        shadow[b] = POISON;
      end
    end else begin
      if (query_if.wr_valid) begin
        check(query_if.shadow_free, "shadow write while the shadow set is busy");
        shadow[int'(query_if.wr_row)*ROW_BEATS+int'(query_if.wr_quarter)] = query_if.wr_data;
      end
      if (query_if.commit) begin
        check_commit();
        query_if.shadow_free <= 1'b0;
        hold_left = hold_cycles;
      end else if (!query_if.shadow_free) begin
        if (hold_left > 0) begin
          hold_left--;
        end else begin
          query_if.shadow_free <= 1'b1;
          free_since = cycle;
        end
      end
    end
  end

  task automatic check_commit();
    part_info_t info;
    int id;
    if (commit_part >= issued.size()) begin
      check(1'b0, "commit without an issued partition");
      return;
    end
    id   = issued[commit_part];
    info = parts[id];
    check(query_if.factor == expected_factor(info.part.job.cfg.softmax_scale[30:0]), $sformatf(
          "factor of partition %0d, scale %h: got %h/%0d",
          id,
          info.part.job.cfg.softmax_scale,
          query_if.factor.sig,
          query_if.factor.exp
          ));
    check(factor_close(info.part.job.cfg.softmax_scale[30:0], query_if.factor), "factor value");
    if (info.fault == QFAULT_NONE && !info.killable) begin
      for (int b = 0; b < info.beats; b++) begin
        check(shadow[b] == read_beat(info.part.job.query_ptr + 64'(64 * b)), $sformatf(
              "shadow beat %0d of partition %0d", b, id));
      end
    end
    if (pace_watch && info.fault == QFAULT_NONE) begin
      int delay;
      delay = int'(cycle - free_since) - info.beats;
      if (delay > pace_worst) begin
        pace_worst = delay;
      end
    end
    for (int b = 0; b < ROWS * ROW_BEATS; b++) begin
      shadow[b] = POISON;
    end
    parts[id].committed = 1'b1;
    commit_part++;
  endtask

  // reads: only for issued partitions, and none presented once the job has been killed a while
  bit request_held;

  always @(posedge clk) begin
    if (!rst_n) begin
      request_held = 1'b0;
    end else begin
      if (query_rd_if.req_valid && !request_held) begin
        int job;
        job = int'(query_rd_if.req_job);
        check(!query_rd_if.req_narrow && !query_rd_if.req_check,
              "Q reads are unchecked full beats");
        check(in_flight[job] > 0, $sformatf("read for job %0d with no partition", job));
        check(!job_kill[job] || cycle - kill_since[job] < 3, $sformatf(
              "read for job %0d after its kill", job));
      end
      request_held = query_rd_if.req_valid && !query_rd_if.req_ready;
    end
  end

  // error reports, of which the first kills the job as the job queue does, and the kill schedule
  always @(posedge clk) begin
    if (!rst_n) begin
      err_if.ready <= 1'b0;
      job_kill <= '0;
    end else begin
      if (err_if.valid && err_if.ready) begin
        check_report();
      end
      err_if.ready <= $urandom_range(99) < 60;
      if (kill_job >= 0 && cycle == kill_at) begin
        if (!job_kill[kill_job]) begin
          job_kill[kill_job] <= 1'b1;
          kill_since[kill_job] = cycle;
        end
        kill_job = -1;
      end
      if (kill_clear) begin
        job_kill <= '0;
        kill_clear = 1'b0;
      end
    end
  end

  task automatic check_report();
    int job;
    job = int'(err_if.job);
    job_reports[job]++;
    case (job_fault[job])
      QFAULT_INVALID:
      check(err_if.status == ST_QUERY_INVALID && err_if.addr == '0, $sformatf(
            "job %0d report %s", job, err_if.status.name()));
      QFAULT_READ:
      check(err_if.status == ST_READ_ERROR && error_burst.exists(err_if.addr), $sformatf(
            "job %0d report %s at %h", job, err_if.status.name(), err_if.addr));
      default: check(1'b0, $sformatf("unexpected report for job %0d", job));
    endcase
    if (!job_kill[job]) begin
      job_kill[job] <= 1'b1;
      kill_since[job] = cycle;
    end
  endtask

  // retirement
  always @(posedge clk) begin
    if (rst_n && retire_if.valid) begin
      int id;
      int job;
      id  = issued[retire_part];
      job = int'(parts[id].part.job.job);
      check(retire_if.job == JOB_W'(job), $sformatf(
            "retire job %0d, expected %0d", retire_if.job, job));
      check(parts[id].committed, $sformatf("partition %0d retired before its commit", id));
      if (in_flight[job] == 1) begin
        check(u_hub.outstanding(JOB_W'(job)) == 0, $sformatf(
              "job %0d retired with reads outstanding", job));
      end
      in_flight[job]--;
      retire_part++;
    end
  end

  task automatic wait_idle();
    while (retire_part != issued.size() || to_issue.size() != 0 || part_if.valid) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    check(commit_part == issued.size(), "one commit per partition");
    for (int j = 0; j < NUM_JOBS; j++) begin
      if (job_fault[j] != QFAULT_NONE) begin
        check(job_reports[j] > 0, $sformatf("job %0d reported its fault", j));
      end
      job_fault[j]   = QFAULT_NONE;
      job_reports[j] = 0;
    end
    kill_clear = 1'b1;
    error_at.delete();
    @(posedge clk);
    @(posedge clk);
  endtask

  // reset in mid-traffic, then a partition in the first cycle after it
  task automatic run_reset(input int traffic_cycles);
    for (int j = 0; j < 6; j++) begin
      add_job(JOB_W'(50 + j), $urandom_range(4, 1), $urandom_range(3, 1), random_query_ptr(
              JOB_W'(50 + j)), random_scale(), QFAULT_NONE, 1'b0);
    end
    repeat (traffic_cycles) @(posedge clk);
    @(negedge clk);
    hold_reset = 1'b1;
    repeat (3) @(negedge clk);
    check(
        !query_rd_if.req_valid && !query_if.wr_valid && !query_if.commit && !err_if.valid &&
          !retire_if.valid,
        "no valid output during reset");
    to_issue.delete();
    issued.delete();
    commit_part = 0;
    retire_part = 0;
    kill_job = -1;
    for (int j = 0; j < NUM_JOBS; j++) begin
      in_flight[j] = 0;
      waiting[j]   = 0;
    end
    add_job(JOB_W'(50), 4, 2, random_query_ptr(JOB_W'(50)), random_scale(), QFAULT_NONE, 1'b0);
    hold_reset = 1'b0;
    @(posedge clk);
    @(negedge clk);
    check(rst_n && part_if.valid && part_if.ready,
          "partition taken in the first cycle after reset");
    wait_idle();
  endtask

  initial begin
    logic [31:0] scales[8];
    int first_commit;
    void'($urandom(SEED_QLOAD_MIXED));
    hold_reset = 1'b1;
    kill_job = -1;
    kill_clear = 1'b0;
    kill_at = 0;
    cycle = 0;
    passed = 0;
    failed = 0;
    commit_part = 0;
    retire_part = 0;
    hold_cycles = 20;
    pace_watch = 1'b0;
    pace_worst = 0;
    latency_min = 50;
    latency_max = 167;
    hub_outstanding = 16;
    hub_accept_pct = 80;
    hub_stall_pct = 10;
    for (int j = 0; j < NUM_JOBS; j++) begin
      in_flight[j] = 0;
      waiting[j] = 0;
      job_fault[j] = QFAULT_NONE;
      job_reports[j] = 0;
      kill_since[j] = 0;
    end
    repeat (5) @(posedge clk);
    @(negedge clk);
    hold_reset = 1'b0;
    repeat (2) @(posedge clk);

    // staging, shadow writes and one commit per partition, every query-token count
    for (int qtok = 1; qtok <= 4; qtok++) begin
      add_job(JOB_W'(qtok), qtok, 3, random_query_ptr(JOB_W'(qtok)), 32'h3DB5_04F3, QFAULT_NONE,
              1'b0);
    end
    wait_idle();
    $display("tb_qload: staging done, %0d checks", passed);

    // factor over a range of scales, including the extremes of the normal range
    scales = '{
        32'h3DB5_04F3,
        32'h3F80_0000,
        32'h0080_0000,
        32'h7F7F_FFFF,
        32'h3FFF_FFFF,
        32'h3E00_0000,
        32'h4120_0000,
        32'h3FB8_AA3B
    };
    for (int k = 0; k < 8; k++) begin
      add_job(JOB_W'(k), 1, 1, random_query_ptr(JOB_W'(k)), scales[k], QFAULT_NONE, 1'b0);
    end
    for (int k = 0; k < 200; k++) begin
      add_job(JOB_W'(8 + k % 40), 1, 1, random_query_ptr(JOB_W'(8 + k % 40)), random_scale(),
              QFAULT_NONE, 1'b0);
      if (k % 40 == 39) begin
        wait_idle();
      end
    end
    wait_idle();
    $display("tb_qload: factor done, %0d checks", passed);

    // invalid Q elements and read errors fail the job, and every partition still commits
    for (int rep = 0; rep < 6; rep++) begin
      add_job(JOB_W'(2 * rep), $urandom_range(4, 1), $urandom_range(3, 1), random_query_ptr(
              JOB_W'(2 * rep)), random_scale(), QFAULT_INVALID, 1'b0);
      add_job(JOB_W'(2 * rep + 1), $urandom_range(4, 1), $urandom_range(3, 1), random_query_ptr(
              JOB_W'(2 * rep + 1)), random_scale(), QFAULT_READ, 1'b0);
      add_job(JOB_W'(20 + rep), $urandom_range(4, 1), 2, random_query_ptr(JOB_W'(20 + rep)),
              random_scale(), QFAULT_NONE, 1'b0);
    end
    wait_idle();
    $display("tb_qload: faults done, %0d checks", passed);

    // killed partitions still commit, with reads in flight
    latency_min = 150;
    latency_max = 167;
    for (int rep = 0; rep < 10; rep++) begin
      add_job(JOB_W'(30 + rep), $urandom_range(4, 1), $urandom_range(4, 1), random_query_ptr(
              JOB_W'(30 + rep)), random_scale(), QFAULT_NONE, 1'b1);
      add_job(JOB_W'(40 + rep), $urandom_range(4, 1), 1, random_query_ptr(JOB_W'(40 + rep)),
              random_scale(), QFAULT_NONE, 1'b0);
      kill_job = 30 + rep;
      kill_at  = cycle + longint'($urandom_range(400, 2));
      wait_idle();
    end
    $display("tb_qload: kill done, %0d checks", passed);

    // back to back: Q is staged by the time the shadow set frees after a 128-token partition
    latency_min = 167;
    latency_max = 167;
    hub_accept_pct = 100;
    hub_stall_pct = 0;
    hold_cycles = 128;
    for (int qtok = 1; qtok <= 4; qtok += 3) begin
      for (int k = 0; k < 24; k++) begin
        add_job(JOB_W'(k), qtok, 1, random_query_ptr(JOB_W'(k)), random_scale(), QFAULT_NONE, 1'b0);
      end
      first_commit = commit_part;
      while (commit_part == first_commit) begin
        @(posedge clk);
      end
      pace_worst = 0;
      pace_watch = 1'b1;
      wait_idle();
      pace_watch = 1'b0;
      $display("tb_qload: back to back, %0d query tokens, worst commit delay %0d cycles", qtok,
               pace_worst);
      check(pace_worst <= 4, "commit follows the shadow swap by the copy time");
    end

    // reset under traffic, at several depths
    hold_cycles = 20;
    for (int rep = 0; rep < 4; rep++) begin
      run_reset($urandom_range(600, 10));
    end
    $display("tb_qload: reset done, %0d checks", passed);

    // mixed random traffic
    latency_min   = 50;
    latency_max   = 167;
    hub_stall_pct = 10;
    for (int round = 0; round < 20; round++) begin
      hold_cycles = $urandom_range(100);
      hub_accept_pct = $urandom_range(100, 40);
      for (int j = 0; j < 8; j++) begin
        qfault_e fault;
        bit killable;
        killable = $urandom_range(99) < 15;
        fault = (killable || $urandom_range(99) < 80) ? QFAULT_NONE :
            qfault_e'($urandom_range(QFAULT_READ, QFAULT_INVALID));
        add_job(JOB_W'(48 + j), $urandom_range(4, 1), $urandom_range(4, 1), random_query_ptr(
                JOB_W'(48 + j)), random_scale(), fault, killable);
        if (killable && kill_job < 0) begin
          kill_job = 48 + j;
          kill_at  = cycle + longint'($urandom_range(600, 1));
        end
      end
      wait_idle();
      kill_job = -1;
    end
    $display("tb_qload: mixed traffic done, %0d partitions", issued.size());

    $display("tb_qload: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
