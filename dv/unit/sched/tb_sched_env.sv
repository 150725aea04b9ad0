// record numbers and sequences are ints that index narrower arrays
// verilator lint_off UNUSEDSIGNAL
module tb_sched_env
  import bza_pkg::*;
#(
    parameter bit RESERVE_AT_ISSUE = 1'b0,
    parameter logic [63:0] SEED = 64'h1
) (
    input  logic        clk,
    output logic        done,
    output int unsigned passed,
    output int unsigned failed
);

  localparam int MAX_RECORDS = 4096;
  localparam int RETIRE_UNITS = 4;
  localparam int UNIT_WALK = 0;
  localparam int UNIT_QUERY = 1;
  localparam int UNIT_FETCH = 2;
  localparam int UNIT_WB = 3;
  localparam int QUEUE_DEPTH = 8;

  // a flag set by append_failed in cycle t stops first issues from cycle t + FLAG_LAG
  localparam int FLAG_LAG = 2;
  localparam int SETTLE = 8;
  localparam int END_BOUND = 80;
  localparam int KILL_BOUND = 16;
  localparam int PROGRESS_CYCLES = 5000;

  typedef struct packed {
    int serial;
    int due;
  } pending_t;

  logic rst_n;
  logic [NUM_JOBS-1:0] job_kill;
  logic seq_clear_valid;
  logic [SEQ_W-1:0] seq_clear_seq;
  logic [NUM_SEQ-1:0] seq_failed;
  logic append_reserved_valid;
  logic [JOB_W-1:0] append_reserved_job;
  logic append_failed_valid;
  logic [JOB_W-1:0] append_failed_job;

  bza_job_if job_in ();
  bza_part_if part_walk ();
  bza_part_if part_query ();
  bza_part_if part_wb ();
  bza_part_if part_append ();
  bza_grant_if grant_walk ();
  bza_retire_if retire_walk ();
  bza_retire_if retire_query ();
  bza_retire_if retire_fetch ();
  bza_retire_if retire_wb ();
  bza_jobend_if job_end ();

  bza_sched #(
      .QUEUE_DEPTH     (QUEUE_DEPTH),
      .RESERVE_AT_ISSUE(RESERVE_AT_ISSUE)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .job_in               (job_in),
      .part_walk            (part_walk),
      .part_query           (part_query),
      .part_wb              (part_wb),
      .part_append          (part_append),
      .grant_walk           (grant_walk),
      .retire_walk          (retire_walk),
      .retire_query         (retire_query),
      .retire_fetch         (retire_fetch),
      .retire_wb            (retire_wb),
      .job_end              (job_end),
      .job_kill             (job_kill),
      .seq_clear_valid      (seq_clear_valid),
      .seq_clear_seq        (seq_clear_seq),
      .seq_failed           (seq_failed),
      .append_reserved_valid(append_reserved_valid),
      .append_reserved_job  (append_reserved_job),
      .append_failed_valid  (append_failed_valid),
      .append_failed_job    (append_failed_job)
  );

  // job records, indexed in descriptor order
  job_t record_job[MAX_RECORDS];
  int record_count[MAX_RECORDS];
  int record_issued[MAX_RECORDS];
  int record_granted[MAX_RECORDS];
  int record_first_grant[MAX_RECORDS];
  int record_retired[MAX_RECORDS][RETIRE_UNITS];
  int record_accept[MAX_RECORDS];
  int record_kill[MAX_RECORDS];
  int record_first_issue[MAX_RECORDS];
  int record_last_issue[MAX_RECORDS];
  int record_last_retire[MAX_RECORDS];
  int record_end[MAX_RECORDS];
  status_e record_status[MAX_RECORDS];
  int record_resolve[MAX_RECORDS];
  bit record_abandoned[MAX_RECORDS];
  int record_affected[MAX_RECORDS];
  int num_records;
  int open_records;

  // model state
  int cycle;
  int source_queue[$];
  bit presenting;
  int present_serial;
  int id_serial[NUM_JOBS];
  int id_release[NUM_JOBS];
  logic [NUM_JOBS-1:0] kill_vector;
  bit flag[NUM_SEQ];
  int flag_settle[NUM_SEQ];
  int flag_pending[NUM_SEQ];
  pending_t retire_fifo[RETIRE_UNITS][$];
  pending_t reserve_events[$];
  pending_t fail_events[$];
  int issued_total;
  // released partitions that wait for their grant, and the grant pulse due this cycle
  int release_fifo[$];
  part_t release_parts[$];
  bit grant_due;
  logic [JOB_W-1:0] grant_due_job;
  int partitions;
  int append_takes;
  int append_stalls;
  int fetch_inflight;
  bit fetch_retire_driven;
  int current_serial;
  bit in_reset;
  int first_cycle_after_reset;
  int last_progress;

  // requests from the test sequence
  int kill_requests[$];
  int fail_requests[$];
  int clear_requests[$];

  // knobs
  int ready_percent;
  int append_ready_percent;
  int present_percent;
  int retire_min[RETIRE_UNITS];
  int retire_max[RETIRE_UNITS];
  int append_min;
  int append_max;
  int append_fail_percent;
  int late_fail_percent;
  int kill_per_mille;
  int clear_percent;
  bit fetch_hold;
  bit append_pause;

  logic [63:0] rng;

  function automatic int unsigned rand32();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng[31:0] ^ rng[63:32];
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'(rand32() % unsigned'(high - low + 1));
  endfunction

  function automatic bit rand_percent(int percent);
    return int'(rand32() % 100) < percent;
  endfunction

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("%m: FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic int max3(int a, int b, int c);
    int m;
    m = a > b ? a : b;
    return m > c ? m : c;
  endfunction

  function automatic bit job_active(int serial);
    return !record_abandoned[serial] && record_end[serial] < 0;
  endfunction

  // stimulus helpers
  task automatic add_job(input int seq, input bit append, input int len, input int part_len,
                         output int serial);
    job_t job;
    job = '0;
    job.desc_index = DESC_IDX_W'(num_records);
    job.seq = SEQ_W'(seq);
    job.kv_head = HEAD_W'(rand32());
    job.qtok = QTOK_W'(rand_range(1, MAX_QTOK));
    job.append = append;
    job.len = LEN_W'(len);
    job.tag = rand32();
    job.table_ptr = {rand32(), rand32()} & ~64'h3F;
    job.query_ptr = {rand32(), rand32()} & ~64'h3F;
    job.out_ptr = {rand32(), rand32()} & ~64'h3F;
    job.scratch_ptr = {rand32(), rand32()} & ~64'h3F;
    job.source_ptr = {rand32(), rand32()} & ~64'h3F;
    job.cfg.part_len = LEN_W'(part_len);
    job.cfg.softmax_scale = 32'h3DB504F3;
    job.cfg.pool_base = {rand32(), rand32()} & ~64'h7FF;
    job.cfg.pool_pages = rand32();
    job.cfg.scale_base = {rand32(), rand32()} & ~64'h3F;
    job.cfg.kv_heads = HEAD_W'(rand_range(1, 255));
    serial = num_records;
    num_records++;
    record_job[serial] = job;
    record_count[serial] = (len + part_len - 1) / part_len;
    record_issued[serial] = 0;
    record_granted[serial] = 0;
    record_first_grant[serial] = -1;
    for (int u = 0; u < RETIRE_UNITS; u++) record_retired[serial][u] = 0;
    record_accept[serial] = -1;
    record_kill[serial] = -1;
    record_first_issue[serial] = -1;
    record_last_issue[serial] = -1;
    record_last_retire[serial] = -1;
    record_end[serial] = -1;
    record_status[serial] = ST_OK;
    record_resolve[serial] = -1;
    record_abandoned[serial] = 1'b0;
    record_affected[serial] = -1;
    open_records++;
    source_queue.push_back(serial);
  endtask

  task automatic add_random_job(input int seqs, input int append_percent);
    int serial;
    int len;
    int part_len;
    int pick;
    pick = rand_range(0, 99);
    if (pick < 70) len = rand_range(1, 256);
    else if (pick < 95) len = rand_range(257, 2048);
    else len = rand_range(2049, 8192);
    pick = rand_range(0, 99);
    if (pick < 80) part_len = 16 * rand_range(1, 32);
    else if (pick < 95) part_len = 16 * rand_range(33, 256);
    else part_len = 4096;
    add_job(rand_range(0, seqs - 1), rand_percent(append_percent), len, part_len, serial);
  endtask

  function automatic bit idle();
    bit empty;
    empty = open_records == 0 && source_queue.size() == 0 && !presenting
        && reserve_events.size() == 0 && fail_events.size() == 0;
    for (int u = 0; u < RETIRE_UNITS; u++) if (retire_fifo[u].size() != 0) empty = 1'b0;
    return empty;
  endfunction

  task automatic wait_cycles(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic wait_idle();
    do @(negedge clk); while (!idle());
  endtask

  task automatic quiet_knobs();
    ready_percent = 100;
    append_ready_percent = 100;
    present_percent = 100;
    for (int u = 0; u < RETIRE_UNITS; u++) begin
      retire_min[u] = 0;
      retire_max[u] = 2;
    end
    append_min = 1;
    append_max = 8;
    append_fail_percent = 0;
    late_fail_percent = 0;
    kill_per_mille = 0;
    clear_percent = 0;
    fetch_hold = 1'b0;
    append_pause = 1'b0;
  endtask

  task automatic noisy_knobs();
    ready_percent = 75;
    append_ready_percent = 70;
    present_percent = 60;
    retire_min[UNIT_WALK] = 1;
    retire_max[UNIT_WALK] = 30;
    retire_min[UNIT_QUERY] = 1;
    retire_max[UNIT_QUERY] = 30;
    retire_min[UNIT_FETCH] = 1;
    retire_max[UNIT_FETCH] = 60;
    retire_min[UNIT_WB] = 5;
    retire_max[UNIT_WB] = 100;
    append_min = 1;
    append_max = 40;
    append_fail_percent = 10;
    late_fail_percent = 5;
    kill_per_mille = 4;
    clear_percent = 2;
    fetch_hold = 1'b0;
    append_pause = 1'b0;
  endtask

  // model reset, in the first cycle of a reset
  function automatic void reset_model();
    for (int s = 0; s < num_records; s++) begin
      if (job_active(s)) begin
        record_abandoned[s] = 1'b1;
        open_records--;
      end
    end
    for (int s = 0; s < source_queue.size(); s++) begin
      if (!record_abandoned[source_queue[s]]) begin
        record_abandoned[source_queue[s]] = 1'b1;
        open_records--;
      end
    end
    source_queue.delete();
    presenting = 1'b0;
    for (int j = 0; j < NUM_JOBS; j++) begin
      id_serial[j]  = -1;
      id_release[j] = -1;
    end
    kill_vector = '0;
    for (int q = 0; q < NUM_SEQ; q++) begin
      flag[q] = 1'b0;
      flag_settle[q] = 0;
      flag_pending[q] = 0;
    end
    for (int u = 0; u < RETIRE_UNITS; u++) retire_fifo[u].delete();
    reserve_events.delete();
    fail_events.delete();
    kill_requests.delete();
    fail_requests.delete();
    clear_requests.delete();
    issued_total = 0;
    release_fifo.delete();
    release_parts.delete();
    grant_due = 1'b0;
    fetch_inflight = 0;
    fetch_retire_driven = 1'b0;
    current_serial = -1;
  endfunction

  // a failed append fails the later jobs of its sequence, never the earlier ones
  function automatic void set_flag(int seq, int at, int origin);
    flag[seq] = 1'b1;
    flag_settle[seq] = at + SETTLE;
    for (int e = origin + 1; e < num_records; e++) begin
      if (int'(record_job[e].seq) == seq && !record_abandoned[e] && record_end[e] < 0
          && record_affected[e] < 0) begin
        record_affected[e] = at;
      end
    end
  endfunction

  function automatic void clear_flag(int seq, int at);
    flag[seq] = 1'b0;
    flag_settle[seq] = at + SETTLE;
    for (int e = 0; e < num_records; e++) begin
      if (int'(record_job[e].seq) == seq && record_end[e] < 0) record_affected[e] = -1;
    end
  endfunction

  // observed transfers
  function automatic void sample_accept();
    if (job_in.valid && job_in.ready) begin
      check(presenting, "job accepted that was not presented");
      if (presenting) begin
        record_accept[present_serial] = cycle;
        if (flag[record_job[present_serial].seq] && record_affected[present_serial] < 0) begin
          record_affected[present_serial] = cycle;
        end
        presenting = 1'b0;
        void'(source_queue.pop_front());
      end
    end
  endfunction

  function automatic void check_first_issue(int serial);
    int seq;
    seq = int'(record_job[serial].seq);
    if (current_serial >= 0 && current_serial != serial) begin
      check(
          record_issued[current_serial] == record_count[current_serial]
            || (record_kill[current_serial] >= 0 && record_kill[current_serial] <= cycle),
          "job started while another job had partitions left");
    end
    current_serial = serial;
    for (int e = 0; e < serial; e++) begin
      if (!record_abandoned[e] && int'(record_job[e].seq) == seq) begin
        if (record_first_issue[e] < 0) begin
          check(record_end[e] >= 0 || record_kill[e] >= 0,
                "job started ahead of an earlier job of its sequence");
        end else if (record_job[e].append) begin
          check(record_resolve[e] >= 0 && record_resolve[e] < cycle,
                "job started before an earlier append of its sequence was reserved");
        end
      end
    end
    check(
        !(flag[seq] && record_affected[serial] >= 0 && record_affected[serial] <= cycle - FLAG_LAG),
        "job of a failed sequence started");
  endfunction

  // release on part_walk, in the issue stage's order
  function automatic void sample_release();
    part_t part;
    int serial;
    int index;
    int part_len;
    int first;
    int tokens;
    if (!part_walk.valid) return;
    part = part_walk.part;
    check(part_walk.ready, "partition released while the walker was not ready");
    check(release_fifo.size() < RELEASE_AHEAD, "more partitions waiting for a grant than allowed");
    serial = id_serial[part.job.job];
    check(serial >= 0 && record_accept[serial] >= 0 && record_end[serial] < 0,
          "partition of a job not in flight");
    if (serial < 0) return;
    index = record_issued[serial];
    part_len = int'(record_job[serial].cfg.part_len);
    first = index * part_len;
    tokens = int'(record_job[serial].len) - first;
    if (tokens > part_len) tokens = part_len;
    check(part.job == record_job[serial], "partition carries the wrong job");
    check(index < record_count[serial], "partition beyond the job's count");
    check(int'(part.index) == index, "partition index");
    check(int'(part.count) == record_count[serial], "partition count");
    check(int'(part.first) == first, "partition first position");
    check(int'(part.tokens) == tokens, "partition token count");
    check(part.last == (index == record_count[serial] - 1), "partition last flag");
    check(int'(part.fslot) == issued_total % FETCH_SLOTS, "fetch slot not round robin");
    check(record_kill[serial] < 0 || record_kill[serial] > cycle,
          "partition released for a killed job");
    if (index == 0) check_first_issue(serial);
    else check(current_serial == serial, "partitions of a started job not back to back");

    record_issued[serial]++;
    if (index == 0) record_first_issue[serial] = cycle;
    record_last_issue[serial] = cycle;
    issued_total++;
    partitions++;
    release_fifo.push_back(serial);
    release_parts.push_back(part);
    retire_fifo[UNIT_WALK].push_back('{serial: serial,
                                     due: cycle + rand_range(retire_min[UNIT_WALK],
                                                             retire_max[UNIT_WALK])});
  endfunction

  // grant on part_query and part_wb, in release order, and its pulse to the walker
  function automatic void sample_grant();
    part_t part;
    int serial;
    check(grant_walk.valid == grant_due && (!grant_due || grant_walk.job == grant_due_job),
          "grant pulse to the walker missing, extra or for another job");
    grant_due = 1'b0;
    if (release_fifo.size() != 0 && part_query.ready && part_wb.ready && !part_append.ready &&
        release_parts[0].job.append && release_parts[0].index == '0 && !part_query.valid &&
        fetch_inflight < FETCH_SLOTS) begin
      append_stalls++;
    end
    if (!part_query.valid) begin
      check(!part_wb.valid && !part_append.valid, "partition valid on only some channels");
      return;
    end
    part = part_query.part;
    check(part_wb.valid, "partition valid on only some channels");
    check(part_query.ready && part_wb.ready, "partition granted while a sink was not ready");
    check(part == part_wb.part, "channels carry different partitions");
    check(release_fifo.size() != 0, "grant without a released partition");
    if (release_fifo.size() == 0) return;
    check(part == release_parts[0], "grant out of release order, or of a changed partition");
    check(fetch_inflight < FETCH_SLOTS, "more than four partitions in the fetch path");
    check(part_append.valid == (part.job.append && part.index == '0),
          "part_append valid exactly for the first partition of an append job");
    serial = release_fifo.pop_front();
    void'(release_parts.pop_front());
    if (part_append.valid) begin
      check(part_append.ready, "partition offered to the append path while it was not ready");
      check(part_append.part == part, "append channel carries a different partition");
      append_takes++;
    end
    grant_due = 1'b1;
    grant_due_job = part.job.job;
    if (record_granted[serial] == 0) record_first_grant[serial] = cycle;
    record_granted[serial]++;
    fetch_inflight++;
    for (int u = 0; u < RETIRE_UNITS; u++) begin
      if (u != UNIT_WALK) begin
        retire_fifo[u].push_back('{serial: serial,
                                 due: cycle + rand_range(retire_min[u], retire_max[u])});
      end
    end

    // appends resolve after the append path takes the first partition
    if (part.index == '0 && record_job[serial].append) begin
      if (RESERVE_AT_ISSUE) begin
        record_resolve[serial] = cycle;
        if (rand_percent(late_fail_percent)) begin
          fail_events.push_back('{serial: serial, due: cycle + rand_range(1, 50)});
        end
      end else if (record_kill[serial] >= 0 && record_kill[serial] <= cycle) begin
        // a job killed before its grant fails its append once the append path takes it
        fail_events.push_back('{serial: serial, due: cycle + rand_range(0, 3)});
      end else if (rand_percent(append_fail_percent)) begin
        fail_events.push_back('{serial: serial, due: cycle + rand_range(append_min, append_max)});
      end else begin
        reserve_events.push_back('{serial: serial, due: cycle + rand_range(append_min, append_max)
                                 });
      end
    end
  endfunction

  function automatic void sample_end();
    int serial;
    int seq;
    if (!job_end.valid) return;
    serial = id_serial[job_end.job];
    check(serial >= 0 && record_accept[serial] >= 0 && record_end[serial] < 0,
          "job end for a job not in flight");
    if (serial < 0 || record_accept[serial] < 0 || record_end[serial] >= 0) return;
    seq = int'(record_job[serial].seq);
    record_end[serial] = cycle;
    record_status[serial] = job_end.status;
    open_records--;
    for (int u = 0; u < RETIRE_UNITS; u++) begin
      check(record_retired[serial][u] == record_issued[serial],
            "job ended with partitions not retired");
    end
    check(record_last_retire[serial] < cycle, "job ended in the cycle of a retirement");
    if (job_end.status == ST_DEPENDENCY) begin
      check(record_issued[serial] == 0, "dependency end after a partition was issued");
      check(flag[seq] && record_affected[serial] >= 0,
            "dependency end without a failed append ahead of the job");
    end else if (job_end.status == ST_OK) begin
      if (record_kill[serial] < 0) begin
        check(record_issued[serial] == record_count[serial],
              "job ended before all partitions issued");
      end
    end else begin
      check(1'b0, "job end with a status other than OK or DEPENDENCY");
    end
    if (record_kill[serial] >= 0) begin
      check(cycle - max3(record_kill[serial], record_last_retire[serial], record_accept[serial]
            ) <= END_BOUND, "killed job ended late");
      if (record_job[serial].append && record_issued[serial] == 0) begin
        flag_pending[seq]--;
        flag_settle[seq] = cycle + SETTLE;
      end
    end
    for (int k = fail_events.size() - 1; k >= 0; k--) begin
      if (fail_events[k].serial == serial) fail_events.delete(k);
    end
    id_release[job_end.job] = cycle + rand_range(1, 4);
  endfunction

  // monitors that run every cycle
  function automatic void monitor();
    bit flags_match;
    flags_match = 1'b1;
    for (int q = 0; q < NUM_SEQ; q++) begin
      if (flag_pending[q] == 0 && cycle >= flag_settle[q] && seq_failed[q] != flag[q]) begin
        flags_match = 1'b0;
      end
    end
    if (!flags_match) check(1'b0, "seq_failed differs from the model");
    for (int j = 0; j < NUM_JOBS; j++) begin
      int serial;
      int seq;
      serial = id_serial[j];
      if (serial >= 0 && record_accept[serial] >= 0 && record_end[serial] < 0 && record_issued[serial] == 0
          && record_kill[serial] < 0) begin
        seq = int'(record_job[serial].seq);
        if (flag[seq] && record_affected[serial] >= 0 && cycle - (record_affected[serial] >
            record_accept[serial] ? record_affected[serial] : record_accept[serial]) == END_BOUND)
        begin
          check(1'b0, "waiting job of a failed sequence did not end");
        end
      end
    end
  endfunction

  function automatic void release_ids();
    for (int j = 0; j < NUM_JOBS; j++) begin
      if (id_release[j] >= 0 && id_release[j] <= cycle) begin
        id_serial[j]   = -1;
        id_release[j]  = -1;
        kill_vector[j] = 1'b0;
      end
    end
  endfunction

  function automatic bit fetch_may_retire(int serial);
    if (fetch_hold) return 1'b0;
    return !record_job[serial].append || record_resolve[serial] >= 0;
  endfunction

  function automatic void kill(int serial, int at);
    int seq;
    if (record_kill[serial] >= 0 || record_end[serial] >= 0 || record_abandoned[serial]) return;
    if (record_accept[serial] < 0 && !(presenting && present_serial == serial)) return;
    seq = int'(record_job[serial].seq);
    record_kill[serial] = at;
    kill_vector[record_job[serial].job] = 1'b1;
    if (!record_job[serial].append) return;
    if (record_issued[serial] == 0) begin
      // the append never started, so it fails with the job
      set_flag(seq, at, serial);
      flag_pending[seq]++;
    end else if (record_granted[serial] != 0 && record_resolve[serial] < 0) begin
      // released but not yet granted, the append path fails it when it takes it
      for (int k = reserve_events.size() - 1; k >= 0; k--) begin
        if (reserve_events[k].serial == serial) reserve_events.delete(k);
      end
      fail_events.push_back('{serial: serial, due: at + rand_range(0, 3)});
    end
  endfunction

  function automatic int pick_free_id();
    int candidates[$];
    for (int j = 0; j < NUM_JOBS; j++) if (id_serial[j] < 0) candidates.push_back(j);
    if (candidates.size() == 0) return -1;
    return candidates[rand_range(0, candidates.size()-1)];
  endfunction

  function automatic bit seq_in_use(int seq);
    for (int j = 0; j < NUM_JOBS; j++) begin
      if (id_serial[j] >= 0 && int'(record_job[id_serial[j]].seq) == seq) return 1'b1;
    end
    return 1'b0;
  endfunction

  // drive the next cycle
  task automatic drive(input bit reset_cycle);
    int next;
    int serial;
    int id;
    next = cycle + 1;

    if (!presenting && source_queue.size() != 0 && rand_percent(present_percent)) begin
      id = pick_free_id();
      if (id >= 0) begin
        serial = source_queue[0];
        record_job[serial].job = JOB_W'(id);
        id_serial[id] = serial;
        presenting = 1'b1;
        present_serial = serial;
      end
    end
    job_in.valid <= presenting;
    job_in.job   <= presenting ? record_job[present_serial] : '0;

    part_walk.ready  <= !reset_cycle && rand_percent(ready_percent);
    part_query.ready <= !reset_cycle && rand_percent(ready_percent);
    part_wb.ready    <= !reset_cycle && rand_percent(ready_percent);
    part_append.ready <= !reset_cycle && rand_percent(append_ready_percent);

    retire_walk.valid  <= 1'b0;
    retire_query.valid <= 1'b0;
    retire_fetch.valid <= 1'b0;
    retire_wb.valid    <= 1'b0;
    fetch_retire_driven = 1'b0;
    append_reserved_valid <= 1'b0;
    append_failed_valid   <= 1'b0;
    seq_clear_valid       <= 1'b0;
    if (reset_cycle) begin
      job_kill <= '0;
      return;
    end

    // retirements, in issue order per unit
    for (int u = 0; u < RETIRE_UNITS; u++) begin
      if (retire_fifo[u].size() != 0 && retire_fifo[u][0].due <= next
          && (u != UNIT_FETCH || fetch_may_retire(
              retire_fifo[u][0].serial
          ))) begin
        serial = retire_fifo[u][0].serial;
        void'(retire_fifo[u].pop_front());
        record_retired[serial][u]++;
        record_last_retire[serial] = next;
        case (u)
          UNIT_WALK: begin
            retire_walk.valid <= 1'b1;
            retire_walk.job   <= record_job[serial].job;
          end
          UNIT_QUERY: begin
            retire_query.valid <= 1'b1;
            retire_query.job   <= record_job[serial].job;
          end
          UNIT_FETCH: begin
            retire_fetch.valid <= 1'b1;
            retire_fetch.job   <= record_job[serial].job;
            fetch_retire_driven = 1'b1;
          end
          default: begin
            retire_wb.valid <= 1'b1;
            retire_wb.job   <= record_job[serial].job;
          end
        endcase
      end
    end

    // kills
    while (kill_requests.size() != 0) kill(kill_requests.pop_front(), next);
    if (kill_per_mille != 0 && rand_range(0, 999) < kill_per_mille) begin
      id = rand_range(0, NUM_JOBS - 1);
      if (id_serial[id] >= 0) kill(id_serial[id], next);
    end
    job_kill <= kill_vector;

    // append reservations and failures
    if (!append_pause || RESERVE_AT_ISSUE) begin
      for (int k = 0; k < reserve_events.size(); k++) begin
        if (reserve_events[k].due <= next) begin
          serial = reserve_events[k].serial;
          reserve_events.delete(k);
          record_resolve[serial] = next;
          append_reserved_valid <= 1'b1;
          append_reserved_job   <= record_job[serial].job;
          if (rand_percent(late_fail_percent)) begin
            fail_events.push_back('{serial: serial, due: next + rand_range(1, 50)});
          end
          break;
        end
      end
    end
    serial = -1;
    if (fail_requests.size() != 0) begin
      serial = fail_requests.pop_front();
    end else if (!append_pause || RESERVE_AT_ISSUE) begin
      for (int k = 0; k < fail_events.size(); k++) begin
        if (fail_events[k].due <= next) begin
          serial = fail_events[k].serial;
          fail_events.delete(k);
          break;
        end
      end
    end
    if (serial >= 0) begin
      for (int k = reserve_events.size() - 1; k >= 0; k--) begin
        if (reserve_events[k].serial == serial) reserve_events.delete(k);
      end
      if (record_resolve[serial] < 0) record_resolve[serial] = next;
      append_failed_valid <= 1'b1;
      append_failed_job   <= record_job[serial].job;
      set_flag(int'(record_job[serial].seq), next, serial);
    end

    // sequence clears
    id = -1;
    if (clear_requests.size() != 0) begin
      id = clear_requests.pop_front();
    end else if (clear_percent != 0 && rand_percent(clear_percent)) begin
      int seq;
      seq = rand_range(0, NUM_SEQ - 1);
      if (flag[seq] && flag_pending[seq] == 0 && !seq_in_use(seq)) id = seq;
    end
    if (id >= 0) begin
      seq_clear_valid <= 1'b1;
      seq_clear_seq   <= SEQ_W'(id);
      clear_flag(id, next);
    end
  endtask

  task automatic clock_model();
    cycle++;
    if (!rst_n) begin
      check(
          !job_in.ready && !part_walk.valid && !part_query.valid && !part_wb.valid
            && !part_append.valid && !grant_walk.valid && !job_end.valid,
          "handshake output active in reset");
      if (!in_reset) reset_model();
      in_reset = 1'b1;
      drive(1'b1);
    end else begin
      if (in_reset) first_cycle_after_reset = cycle;
      in_reset = 1'b0;
      if ((job_in.valid && job_in.ready) || part_walk.valid || part_query.valid || job_end.valid
          || idle()) begin
        last_progress = cycle;
      end else if (cycle - last_progress > PROGRESS_CYCLES) begin
        $display("%m: no accept, release, grant or job end for %0d cycles", PROGRESS_CYCLES);
        $fatal(1, "progress watchdog");
      end
      sample_accept();
      sample_release();
      sample_grant();
      if (fetch_retire_driven) fetch_inflight--;
      sample_end();
      monitor();
      release_ids();
      drive(1'b0);
    end
  endtask

  always @(posedge clk) clock_model();

  // progress watchdog
  localparam int unsigned STALL_LIMIT = 10000;

  logic progress;
  int unsigned stall_cycles = 0;

  assign progress = (job_in.valid && job_in.ready) || part_walk.valid || part_query.valid
      || job_end.valid || done;

  always @(posedge clk) begin
    if (!rst_n || progress) stall_cycles <= 0;
    else stall_cycles <= stall_cycles + 1;
    if (stall_cycles >= STALL_LIMIT) $fatal(1, "%m: no progress for %0d cycles", STALL_LIMIT);
  end

  // test sequences
  task automatic test_partition_arithmetic();
    int serial;
    int lengths[$];
    int part_lengths[$];
    quiet_knobs();
    lengths = '{
        1,
        15,
        16,
        17,
        31,
        32,
        33,
        4095,
        4096,
        4097,
        8192,
        8193,
        1,
        77777,
        131072,
        4080,
        4081,
        12241,
        131072,
        131071
    };
    part_lengths = '{
        16,
        16,
        16,
        16,
        16,
        16,
        16,
        4096,
        4096,
        4096,
        4096,
        4096,
        131072,
        131072,
        131072,
        4080,
        4080,
        4080,
        4096,
        131056
    };
    for (int k = 0; k < lengths.size(); k++) begin
      add_job(k % 7, 1'b0, lengths[k], part_lengths[k], serial);
    end
    for (int k = 0; k < 40; k++) begin
      add_job(k % 5, 1'b0, rand_range(1, MAX_CONTEXT), 16 * rand_range(1, MAX_CONTEXT / 16),
              serial);
    end
    add_job(3, 1'b0, MAX_CONTEXT, 16, serial);
    wait_idle();
    check(record_status[serial] == ST_OK && record_issued[serial] == 8192,
          "131072 tokens at 16 per partition");
  endtask

  task automatic test_back_to_back();
    int first_job;
    int second_job;
    int third_job;
    quiet_knobs();
    retire_max[UNIT_FETCH] = 0;
    add_job(10, 1'b0, 64, 16, first_job);
    add_job(11, 1'b0, 48, 16, second_job);
    add_job(12, 1'b0, 7 * 16, 16, third_job);
    wait_idle();
    check(record_last_issue[first_job] - record_first_issue[first_job] == 3,
          "four partitions not issued on consecutive cycles");
    check(
        record_first_issue[second_job] > record_last_issue[first_job]
          && record_first_issue[third_job] > record_last_issue[second_job],
        "jobs issued out of order");
  endtask

  task automatic test_fetch_limit();
    int serial;
    quiet_knobs();
    fetch_hold = 1'b1;
    add_job(20, 1'b0, 10 * 16, 16, serial);
    wait_cycles(60);
    check(record_granted[serial] == FETCH_SLOTS, "fetch path not filled to four partitions");
    check(record_issued[serial] == FETCH_SLOTS + RELEASE_AHEAD,
          "walker not given the partitions ahead of the fetch path");
    fetch_hold = 1'b0;
    wait_idle();
    noisy_knobs();
    kill_per_mille = 0;
    append_fail_percent = 0;
    late_fail_percent = 0;
    clear_percent = 0;
    for (int k = 0; k < 40; k++)
      add_job(k % 9, 1'b0, rand_range(1, 600), 16 * rand_range(1, 8), serial);
    wait_idle();
  endtask

  task automatic test_hold_and_pass();
    int appender;
    int held;
    int other;
    int later;
    quiet_knobs();
    append_pause = 1'b1;
    add_job(5, 1'b1, 32, 16, appender);
    add_job(5, 1'b0, 16, 16, held);
    add_job(9, 1'b0, 16, 16, other);
    add_job(5, 1'b0, 40, 16, later);
    wait_cycles(100);
    check(record_first_issue[appender] >= 0, "append job not started");
    check(record_first_issue[other] >= 0, "job of another sequence did not pass the held job");
    if (!RESERVE_AT_ISSUE) begin
      check(record_first_issue[held] < 0 && record_first_issue[later] < 0,
            "job started while an earlier append of its sequence was unreserved");
    end
    append_pause = 1'b0;
    wait_idle();
    check(record_status[held] == ST_OK && record_status[later] == ST_OK,
          "held jobs did not complete");
    check(
        record_first_issue[held] > record_resolve[appender] && record_first_issue[later] > record_first_issue[held],
        "held jobs started out of order");
  endtask

  task automatic test_append_channel();
    int appender;
    int plain_job;
    int held;
    int begin_cycle;
    quiet_knobs();
    append_ready_percent = 0;
    add_job(12, 1'b1, 3 * 16, 16, appender);
    add_job(13, 1'b0, 2 * 16, 16, plain_job);
    add_job(12, 1'b0, 16, 16, held);
    wait_cycles(60);
    check(record_first_grant[appender] < 0, "append job granted while part_append was not ready");
    check(record_first_grant[plain_job] < 0, "job granted past the stalled first partition");
    check(record_first_issue[held] < 0, "job released before the append of its sequence was taken");
    begin_cycle = cycle;
    append_ready_percent = 100;
    wait_idle();
    check(record_first_grant[appender] > begin_cycle, "append job not granted once ready");
    check(record_issued[plain_job] == 2 && record_status[plain_job] == ST_OK,
          "job without append after the stall");
    check(record_first_issue[held] > record_resolve[appender],
          "job issued before the append of its sequence was resolved");
    quiet_knobs();
  endtask

  task automatic test_append_failure();
    int appender;
    int waiting  [2];
    int late;
    int cleared;
    int other;
    quiet_knobs();
    append_pause = 1'b1;
    retire_min[UNIT_FETCH] = 10;
    retire_max[UNIT_FETCH] = 20;
    add_job(3, 1'b1, 40 * 16, 16, appender);
    add_job(3, 1'b0, 64, 16, waiting[0]);
    add_job(8, 1'b0, 64, 16, other);
    add_job(3, 1'b1, 32, 16, waiting[1]);
    while (record_first_grant[appender] < 0) wait_cycles(1);
    wait_cycles(5);
    fail_requests.push_back(appender);
    wait_cycles(30);
    for (int k = 0; k < 2; k++) begin
      check(record_status[waiting[k]] == ST_DEPENDENCY && record_end[waiting[k]] >= 0,
            "waiting job of a failed sequence did not end with DEPENDENCY");
    end
    check(seq_failed[3], "append-failed flag not set");
    add_job(3, 1'b0, 16, 16, late);
    wait_cycles(30);
    check(record_status[late] == ST_DEPENDENCY && record_end[late] >= 0,
          "job arriving at a failed sequence did not end with DEPENDENCY");
    append_pause = 1'b0;
    wait_idle();
    check(record_status[appender] == ST_OK && record_status[other] == ST_OK,
          "unrelated jobs disturbed");
    clear_requests.push_back(3);
    wait_cycles(4);
    check(!seq_failed[3], "seq_clear did not clear the flag");
    add_job(3, 1'b1, 16, 16, cleared);
    wait_idle();
    check(record_status[cleared] == ST_OK && record_issued[cleared] == 1,
          "job after seq_clear failed");
  endtask

  task automatic test_kill();
    int blocker;
    int plain;
    int appender;
    int dependent;
    int running;
    int parked;
    quiet_knobs();

    // killed while waiting in the queue
    retire_min[UNIT_FETCH] = 30;
    retire_max[UNIT_FETCH] = 40;
    add_job(1, 1'b0, 40 * 16, 16, blocker);
    add_job(2, 1'b0, 64, 16, plain);
    add_job(4, 1'b1, 64, 16, appender);
    add_job(4, 1'b0, 64, 16, dependent);
    while (record_accept[dependent] < 0) wait_cycles(1);
    wait_cycles(20);
    kill_requests.push_back(plain);
    kill_requests.push_back(appender);
    wait_cycles(KILL_BOUND);
    check(record_end[plain] >= 0 && record_issued[plain] == 0,
          "waiting job not ended at once by a kill");
    check(record_end[appender] >= 0 && record_issued[appender] == 0,
          "waiting append job not ended at once by a kill");
    wait_cycles(SETTLE);
    check(seq_failed[4], "killed append did not set the sequence flag");
    check(record_end[dependent] >= 0 && record_status[dependent] == ST_DEPENDENCY,
          "job behind a killed append did not end with DEPENDENCY");

    // killed after issue
    add_job(6, 1'b0, 30 * 16, 16, running);
    while (record_issued[running] < 5) wait_cycles(1);
    kill_requests.push_back(running);
    wait_idle();
    check(record_issued[running] < record_count[running] && record_status[running] == ST_OK,
          "killed running job");
    clear_requests.push_back(4);
    wait_cycles(4);

    // killed in the issue stage before its first partition
    quiet_knobs();
    fetch_hold = 1'b1;
    add_job(1, 1'b0, 8 * 16, 16, blocker);
    add_job(7, 1'b1, 64, 16, parked);
    wait_cycles(40);
    check(record_issued[blocker] == 8 && record_issued[parked] == 0,
          "fetch path and grant queue not full");
    kill_requests.push_back(parked);
    wait_cycles(KILL_BOUND);
    check(record_end[parked] >= 0 && record_issued[parked] == 0,
          "parked job not ended at once by a kill");
    fetch_hold = 1'b0;
    wait_idle();
    wait_cycles(SETTLE);
    check(seq_failed[7], "killed append did not set the sequence flag");
    clear_requests.push_back(7);
    wait_cycles(4);
  endtask

  task automatic test_kill_behind_older();
    int blocker;
    int older;
    int appender;
    int younger;
    quiet_knobs();

    // older job of the sequence waiting in the start queue
    retire_min[UNIT_FETCH] = 30;
    retire_max[UNIT_FETCH] = 40;
    add_job(1, 1'b0, 40 * 16, 16, blocker);
    add_job(11, 1'b0, 64, 16, older);
    add_job(11, 1'b1, 64, 16, appender);
    add_job(11, 1'b0, 64, 16, younger);
    while (record_accept[younger] < 0) wait_cycles(1);
    wait_cycles(20);
    check(record_first_issue[older] < 0, "older job not waiting when the append is killed");
    kill_requests.push_back(appender);
    wait_cycles(KILL_BOUND);
    check(record_end[appender] >= 0 && record_issued[appender] == 0,
          "waiting append job not ended at once by a kill");
    wait_cycles(SETTLE);
    check(seq_failed[11], "killed append did not set the sequence flag");
    check(record_end[younger] >= 0 && record_status[younger] == ST_DEPENDENCY,
          "job behind a killed append did not end with DEPENDENCY");
    wait_idle();
    check(record_status[older] == ST_OK && record_issued[older] == record_count[older],
          "job ahead of a killed append did not run");
    clear_requests.push_back(11);
    wait_cycles(4);

    // older append of the sequence parked in the issue stage
    quiet_knobs();
    fetch_hold = 1'b1;
    add_job(1, 1'b0, 8 * 16, 16, blocker);
    add_job(12, 1'b1, 64, 16, older);
    add_job(12, 1'b1, 64, 16, appender);
    add_job(12, 1'b0, 16, 16, younger);
    wait_cycles(40);
    check(record_issued[blocker] == 8 && record_issued[older] == 0,
          "fetch path and grant queue not full");
    kill_requests.push_back(appender);
    wait_cycles(KILL_BOUND);
    check(record_end[appender] >= 0 && record_issued[appender] == 0,
          "waiting append job not ended at once by a kill");
    fetch_hold = 1'b0;
    wait_idle();
    check(seq_failed[12], "killed append did not set the sequence flag");
    check(record_status[older] == ST_OK && record_issued[older] == record_count[older],
          "parked job ahead of a killed append did not run");
    check(record_status[younger] == ST_DEPENDENCY && record_issued[younger] == 0,
          "job behind a killed append did not end with DEPENDENCY");
    clear_requests.push_back(12);
    wait_cycles(4);
  endtask

  task automatic test_random(input int jobs);
    noisy_knobs();
    for (int k = 0; k < jobs; k++) add_random_job(6, 50);
    wait_idle();
    quiet_knobs();
    for (int q = 0; q < NUM_SEQ; q++) if (flag[q]) clear_requests.push_back(q);
    wait_cycles(SETTLE);
  endtask

  task automatic test_reset();
    int serial;
    noisy_knobs();
    for (int k = 0; k < 60; k++) add_random_job(6, 50);
    wait_cycles(400);
    rst_n = 1'b0;
    wait_cycles(4);
    quiet_knobs();
    add_job(2, 1'b1, 100, 32, serial);
    wait_cycles(2);
    check(record_accept[serial] < 0, "job accepted in reset");
    rst_n = 1'b1;
    wait_idle();
    check(record_accept[serial] == first_cycle_after_reset, "job not accepted in the first cycle");
    check(record_status[serial] == ST_OK && record_issued[serial] == 4, "job after reset");
    noisy_knobs();
    for (int k = 0; k < 60; k++) add_random_job(6, 50);
    wait_idle();
    quiet_knobs();
    for (int q = 0; q < NUM_SEQ; q++) if (flag[q]) clear_requests.push_back(q);
    wait_cycles(SETTLE);
  endtask

  task automatic final_checks();
    for (int s = 0; s < num_records; s++) begin
      if (!record_abandoned[s]) check(record_end[s] >= 0, "job never ended");
    end
    check(fetch_inflight == 0, "fetch path not empty at the end");
    check(release_fifo.size() == 0, "released partitions never granted");
    check(append_takes != 0 && append_stalls != 0, $sformatf(
          "append channel exercised (%0d taken, %0d cycles stalled on its ready)",
          append_takes,
          append_stalls
          ));
  endtask

  initial begin
    rng = SEED;
    cycle = 0;
    passed = 0;
    failed = 0;
    done = 1'b0;
    num_records = 0;
    open_records = 0;
    partitions = 0;
    append_takes = 0;
    append_stalls = 0;
    in_reset = 1'b0;
    first_cycle_after_reset = -1;
    last_progress = 0;
    rst_n = 1'b0;
    job_kill = '0;
    quiet_knobs();
    reset_model();
    wait_cycles(5);
    rst_n = 1'b1;

    test_partition_arithmetic();
    test_back_to_back();
    test_fetch_limit();
    test_hold_and_pass();
    test_append_channel();
    test_append_failure();
    test_kill();
    test_kill_behind_older();
    test_random(400);
    test_reset();
    final_checks();
    $display("%m: %0d jobs, %0d partitions, %0d cycles", num_records, partitions, cycle);
    done = 1'b1;
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
