// testbench processes share counters and start from declared values
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
module tb_comb;
  import bza_pkg::*;
  import bza_wb_pkg::*;

  localparam int unsigned WATCHDOG = 2000000;
  localparam int unsigned RATE_JOB = 23;
  localparam int unsigned RATE_PARTS = 120;
  localparam int unsigned LONG_JOB = RATE_JOB + 1;
  localparam int unsigned LONG_PARTS = 60;
  localparam int unsigned SHORT_JOB = RATE_JOB + 2;
  localparam int unsigned QUEUE_LONG_FIRST = SHORT_JOB + 1;
  localparam int unsigned QUEUE_LONGS = 4;
  localparam int unsigned QUEUE_LONG_PARTS = 120;
  localparam int unsigned QUEUE_SHORT = QUEUE_LONG_FIRST + QUEUE_LONGS;
  localparam int unsigned QUEUE_LATE = QUEUE_SHORT + 1;
  localparam int unsigned ORDER_LONG_FIRST = QUEUE_LATE + 1;
  localparam int unsigned ORDER_SHORT_FIRST = ORDER_LONG_FIRST + 2;
  localparam int unsigned ORDER_SHORT_PARTS = 7;
  localparam int unsigned JOBS = ORDER_SHORT_FIRST + 2;
  localparam int unsigned LONG_TURN_BEATS = 17 * QUEUE_LONG_PARTS + 1;
  localparam longint unsigned REGION_BASE = 64'h2_0000_0000;
  localparam longint unsigned REGION_SIZE = 64'h100_0000;
  localparam real NEG_INF = $bitstoreal(64'hFFF0_0000_0000_0000);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $fatal(1, "tb_comb: watchdog expired at cycle %0d", cycle);
    end
  end

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) begin
        $error("tb_comb: %s (cycle %0d)", what, cycle);
      end
    end
  endfunction

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  bza_comb_if comb_if ();
  bza_comb_rd_if rd_if[NUM_PORTS] ();
  logic out_valid;
  quarter_t out_meta;
  fp64_t out_sum;
  fp64_t out_acc[LANES_PER_BEAT];
  logic out_take;
  logic take_enable;

  assign out_take = out_valid && take_enable;

  bza_wb_comb dut (
      .clk(clk),
      .rst_n(rst_n),
      .comb(comb_if),
      .rd(rd_if),
      .out_valid(out_valid),
      .out_meta(out_meta),
      .out_sum(out_sum),
      .out_acc(out_acc),
      .out_take(out_take)
  );

  // scratch memory, one 512-bit beat per 64-byte address
  bit [AXI_DATA_W-1:0] mem[longint unsigned];

  function automatic bit [AXI_DATA_W-1:0] beat_of(input longint unsigned addr);
    if (mem.exists(addr >> 6)) begin
      return mem[addr>>6];
    end
    return '0;
  endfunction

  function automatic void put_word(input longint unsigned addr, input real value);
    automatic longint unsigned beat = addr >> 6;
    automatic bit [AXI_DATA_W-1:0] data = mem.exists(beat) ? mem[beat] : '0;
    data[(addr[5:3])*64+:64] = $realtobits(value);
    mem[beat] = data;
  endfunction

  // jobs and their expected rows
  int job_parts[JOBS];
  int job_qtok[JOBS];
  longint unsigned job_scratch[JOBS];
  longint unsigned job_out[JOBS];
  int job_stop_at[JOBS];
  longint unsigned job_error_addr[JOBS];
  real expect_sum[JOBS][MAX_ROWS];
  real expect_acc[JOBS][MAX_ROWS][HEAD_DIM];
  int expect_max[JOBS][MAX_ROWS];

  function automatic real random_value(input int kind);
    automatic real magnitude = real'($urandom_range(1 << 20, 1)) / real'(1 << 20);
    automatic int  exp = $urandom_range(40) - 20;
    if (kind == 1) begin
      exp = exp - 1030;
    end
    if (chance(5)) begin
      return 0.0;
    end
    return (chance(50) ? -1.0 : 1.0) * magnitude * (2.0 ** exp);
  endfunction

  function automatic void build_job(input int job);
    automatic int parts = job_parts[job];
    automatic int rows = 8 * job_qtok[job];
    for (int row = 0; row < rows; row++) begin
      automatic real maxima[] = new[parts];
      automatic real top = NEG_INF;
      automatic int empty_row = chance(5);
      for (int part = 0; part < parts; part++) begin
        automatic int draw = $urandom_range(99);
        if ((empty_row && part != parts - 1) || draw < 8) begin
          maxima[part] = NEG_INF;
        end else if (draw < 14) begin
          maxima[part] = -real'($urandom_range(760, 690));
        end else begin
          maxima[part] = real'($urandom_range(40)) - 20.0;
        end
        if (maxima[part] > top) begin
          top = maxima[part];
        end
      end
      if (top == NEG_INF) begin
        maxima[parts-1] = 3.0;
        top = 3.0;
      end
      expect_sum[job][row] = 0.0;
      for (int d = 0; d < HEAD_DIM; d++) begin
        expect_acc[job][row][d] = 0.0;
      end
      expect_max[job][row] = int'(top);
      for (int part = 0; part < parts; part++) begin
        automatic
        longint unsigned
        base = job_scratch[job] + longint'(SCRATCH_ROW_BYTES) * longint'(parts * row + part);
        automatic bit empty = maxima[part] == NEG_INF;
        automatic bit used = !empty && maxima[part] - top >= -700.0;
        automatic real scale = used ? 2.0 ** (maxima[part] - top) : 0.0;
        automatic real sum = empty ? 0.0 : random_value(0) + 2.0;
        put_word(base, maxima[part]);
        put_word(base + 8, sum);
        put_word(base + 16, part == parts - 1 ? top : 0.0);
        if (used) begin
          expect_sum[job][row] += sum * scale;
        end
        for (int d = 0; d < HEAD_DIM; d++) begin
          automatic real value = empty ? 0.0 : random_value(chance(3) ? 1 : 0);
          put_word(base + 64 + 8 * d, value);
          if (used) begin
            expect_acc[job][row][d] += value * scale;
          end
        end
      end
    end
  endfunction

  // Queue side: each job takes a free entry drawn at random. The rate job starts once every
  // earlier job has ended, and the long and short pair once the rate job has ended. Then
  // four long jobs follow, of which at most three hold an entry at once as in the combine
  // queue, and a short job is offered ahead of the fourth while the first is being read,
  // and a second one while the first reads its last row. Last, two long jobs take entries
  // 1 and 2, and two short jobs take entries 0 and 3 a few cycles apart during a turn of
  // the first long job. The jobs of the last two groups take fixed entries, in which turns
  // by entry number would let the later short job or the second long job read first. The
  // second long job of the last group is stopped before it reads and ends before the first.
  int entry_job[COMB_ENTRIES];
  bit entry_busy[COMB_ENTRIES];
  int next_job = 0;
  int next_entry = 0;
  int jobs_ended = 0;
  int job_rows_seen[JOBS];
  bit job_ended[JOBS];
  bit job_error_seen[JOBS];
  longint unsigned job_started_at[JOBS];
  longint unsigned job_ended_at[JOBS];
  int stop_delay[COMB_ENTRIES];
  int queue_short_delay;

  function automatic int offered_job(input int position);
    if (position == QUEUE_SHORT - 1) begin
      return QUEUE_SHORT;
    end else if (position == QUEUE_SHORT) begin
      return QUEUE_LATE;
    end else if (position == QUEUE_LATE) begin
      return QUEUE_SHORT - 1;
    end
    return position;
  endfunction

  function automatic int fixed_entry(input int job);
    if (job >= QUEUE_LONG_FIRST && job < QUEUE_SHORT - 1) begin
      return job - QUEUE_LONG_FIRST;
    end else if (job == QUEUE_SHORT - 1) begin
      return 0;
    end else if (job == QUEUE_SHORT || job == QUEUE_LATE) begin
      return 3;
    end else if (job >= ORDER_LONG_FIRST && job < ORDER_SHORT_FIRST) begin
      return job - ORDER_LONG_FIRST + 1;
    end else if (job == ORDER_SHORT_FIRST) begin
      return 0;
    end else if (job == ORDER_SHORT_FIRST + 1) begin
      return 3;
    end
    return -1;
  endfunction

  function automatic int longs_held();
    automatic int count = 0;
    for (int e = 0; e < COMB_ENTRIES; e++) begin
      if (entry_busy[e] && job_parts[entry_job[e]] * job_qtok[entry_job[e]] > 15) begin
        count++;
      end
    end
    return count;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      comb_if.start_valid <= 1'b0;
      comb_if.stop <= '0;
      comb_if.error_ready <= 1'b0;
      for (int e = 0; e < COMB_ENTRIES; e++) begin
        entry_busy[e] = 1'b0;
        stop_delay[e] = -1;
      end
    end else begin
      if (comb_if.start_valid && comb_if.start_ready) begin
        job_started_at[offered_job(next_job)] = cycle;
        next_job++;
        comb_if.start_valid <= 1'b0;
      end
      if (comb_if.end_valid) begin
        automatic int e = int'(comb_if.end_entry);
        automatic int job = entry_job[e];
        check(entry_busy[e], "end of an entry not taken");
        check(!job_ended[job], "entry ended twice");
        check(job_rows_seen[job] == 32 * job_qtok[job], $sformatf(
              "job %0d ended after %0d of %0d quarters", job, job_rows_seen[job], 32 * job_qtok[job]
              ));
        job_ended[job] = 1'b1;
        job_ended_at[job] = cycle;
        entry_busy[e] = 1'b0;
        comb_if.stop[e] <= 1'b0;
        stop_delay[e] = -1;
        jobs_ended++;
      end
      for (int e = 0; e < COMB_ENTRIES; e++) begin
        if (entry_busy[e] && stop_delay[e] > 0) begin
          stop_delay[e]--;
        end else if (entry_busy[e] && stop_delay[e] == 0) begin
          comb_if.stop[e] <= 1'b1;
          stop_delay[e] = -1;
        end
      end
      comb_if.error_ready <= comb_if.error_valid && !comb_if.error_ready && chance(50);
      if (comb_if.error_valid && comb_if.error_ready) begin
        automatic int e = int'(comb_if.error_entry);
        automatic int job = entry_job[e];
        check(job_error_addr[job] != 0, $sformatf("read error reported for job %0d", job));
        check(
            comb_if.error_addr <= job_error_addr[job] &&
              comb_if.error_addr + 32 * 64 > job_error_addr[job],
            "read error address is the first address of the failing burst");
        job_error_seen[job] = 1'b1;
        stop_delay[e] = $urandom_range(12, 2);
      end
      if (!comb_if.start_valid || comb_if.start_ready) begin
        automatic int free_entries[$];
        automatic bit allowed = next_job < JOBS;
        for (int e = 0; e < COMB_ENTRIES; e++) begin
          if (!entry_busy[e]) begin
            free_entries.push_back(e);
          end
        end
        if (next_job == RATE_JOB) begin
          allowed = jobs_ended == RATE_JOB;
        end else if (next_job == LONG_JOB) begin
          allowed = job_ended[RATE_JOB];
        end else if (next_job == QUEUE_LONG_FIRST) begin
          allowed = jobs_ended == QUEUE_LONG_FIRST;
        end else if (next_job == QUEUE_SHORT - 1) begin
          allowed = cycle >= job_started_at[QUEUE_LONG_FIRST] + longint'(queue_short_delay);
        end else if (next_job == QUEUE_SHORT) begin
          allowed = last_row_read[QUEUE_LONG_FIRST];
        end else if (next_job == QUEUE_LATE) begin
          allowed = longs_held() < COMB_ENTRIES - 1;
        end else if (next_job == ORDER_LONG_FIRST) begin
          allowed = jobs_ended == ORDER_LONG_FIRST;
        end else if (next_job == ORDER_SHORT_FIRST) begin
          allowed = job_first_read_at[ORDER_LONG_FIRST] != 0 &&
              cycle >= job_first_read_at[ORDER_LONG_FIRST] + 200;
        end else if (next_job == ORDER_SHORT_FIRST + 1) begin
          allowed = cycle >= job_started_at[ORDER_SHORT_FIRST] + 3;
        end
        if (fixed_entry(offered_job(next_job)) >= 0) begin
          free_entries.delete();
          if (!entry_busy[fixed_entry(offered_job(next_job))]) begin
            free_entries.push_back(fixed_entry(offered_job(next_job)));
          end
        end
        if (allowed && free_entries.size() != 0 &&
            (next_job == SHORT_JOB || next_job >= QUEUE_LONG_FIRST || chance(
                30
            ))) begin
          automatic int job = offered_job(next_job);
          next_entry = free_entries[$urandom_range(free_entries.size()-1)];
          entry_job[next_entry] = job;
          entry_busy[next_entry] = 1'b1;
          stop_delay[next_entry] = job_stop_at[job];
          comb_if.start_valid <= 1'b1;
          comb_if.start_entry <= COMB_ENTRY_W'(next_entry);
          comb_if.start_job <= JOB_W'(job);
          comb_if.start_qtok <= QTOK_W'(job_qtok[job]);
          comb_if.start_count <= PART_CNT_W'(job_parts[job]);
          comb_if.start_scratch <= job_scratch[job];
          comb_if.start_out <= job_out[job];
        end
      end
    end
  end

  // read ports: bursts answered after a random latency, beats of different IDs interleaved
  typedef struct {
    int unsigned id;
    longint unsigned addr;
    int unsigned len;
    int unsigned beat;
    longint unsigned ready_at;
  } burst_t;

  longint unsigned scratch_beats = 0;
  longint unsigned first_read = 0;
  longint unsigned job_first_read_at[JOBS];
  longint unsigned job_last_read_at[JOBS];
  longint unsigned beats_before_short = 0;
  longint unsigned beats_before_late = 0;
  longint unsigned beats_before_order = 0;
  bit last_row_read[JOBS];

  // bursts of the four long jobs and the short one, by the cycle their address was offered
  typedef struct {
    longint unsigned offered_at;
    int job;
    int unsigned len;
  } issued_t;

  issued_t queue_issued[$];
  longint unsigned last_beat = 0;
  int rate_ports_whole = 0;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    burst_t bursts[$];
    bit ar_waiting = 1'b0;
    longint unsigned ar_offered_at = 0;

    always @(posedge clk) begin
      if (!rst_n) begin
        rd_if[p].ar_ready   <= 1'b0;
        rd_if[p].beat_valid <= 1'b0;
        bursts.delete();
      end else begin
        rd_if[p].beat_valid <= 1'b0;
        if (rd_if[p].ar_valid && !ar_waiting) begin
          ar_waiting = 1'b1;
          ar_offered_at = cycle;
        end
        if (rd_if[p].ar_valid && rd_if[p].ar_ready) begin
          automatic burst_t burst;
          ar_waiting = 1'b0;
          burst.id = int'(rd_if[p].ar_id);
          burst.addr = rd_if[p].ar_addr;
          burst.len = int'(rd_if[p].ar_len) + 1;
          burst.beat = 0;
          burst.ready_at = cycle + longint'($urandom_range(167, 50));
          check(burst.id >= COMB_ID_BASE && burst.id < COMB_ID_BASE + COMB_PORT_BURSTS,
                "combiner ID range");
          foreach (bursts[i]) begin
            check(bursts[i].id != burst.id, "combiner ID reused while outstanding");
          end
          check(bursts.size() < COMB_PORT_BURSTS, "at most three combiner bursts per port");
          check(burst.addr[5:0] == 0, "burst aligned to a beat");
          check((burst.addr & 64'hFFF) + 64 * burst.len <= 4096, "burst within 4 KB");
          check(burst.len <= MAX_BURST_BEATS, "burst of at most 32 beats");
          if (first_read == 0) begin
            first_read = cycle;
          end
          for (int job = QUEUE_LONG_FIRST; job < JOBS; job++) begin
            if (burst.addr >= job_scratch[job] && burst.addr < job_scratch[job] +
                longint'(SCRATCH_ROW_BYTES) * longint'(job_parts[job] * 8 * job_qtok[job])) begin
              if (job_first_read_at[job] == 0 || ar_offered_at < job_first_read_at[job]) begin
                job_first_read_at[job] = ar_offered_at;
              end
              if (ar_offered_at > job_last_read_at[job]) begin
                job_last_read_at[job] = ar_offered_at;
              end
              queue_issued.push_back('{offered_at: ar_offered_at, job: job, len: burst.len});
              if (burst.addr >= job_scratch[job] + longint'(SCRATCH_ROW_BYTES) *
                  longint'(job_parts[job] * (8 * job_qtok[job] - 1))) begin
                last_row_read[job] = 1'b1;
              end
            end
          end
          bursts.push_back(burst);
        end
        rd_if[p].ar_ready <= chance(80);
        if (bursts.size() != 0 && chance(90)) begin
          automatic int pick = -1;
          for (int i = 0; i < bursts.size(); i++) begin
            if (bursts[i].ready_at <= cycle && (pick < 0 || (rate_ports_whole == 0 && chance(
                    40
                )))) begin
              pick = i;
            end
          end
          if (pick >= 0) begin
            automatic longint unsigned addr = bursts[pick].addr + 64 * bursts[pick].beat;
            rd_if[p].beat_valid <= 1'b1;
            rd_if[p].beat_id <= AXI_ID_W'(bursts[pick].id);
            rd_if[p].beat_data <= beat_of(addr);
            rd_if[p].beat_err <= 1'b0;
            for (int job = 0; job < JOBS; job++) begin
              if (job_error_addr[job] != 0 && job_error_addr[job] == addr) begin
                rd_if[p].beat_err <= 1'b1;
              end
            end
            rd_if[p].beat_last <= bursts[pick].beat + 1 == bursts[pick].len;
            scratch_beats++;
            last_beat = cycle;
            bursts[pick].beat++;
            if (bursts[pick].beat == bursts[pick].len) begin
              bursts.delete(pick);
            end
          end
        end
      end
    end
  end

  // rows offered to normalization, taken on most cycles
  int quarter_expected = 0;
  int row_expected[JOBS];

  always @(posedge clk) begin
    if (!rst_n) begin
      take_enable <= 1'b0;
    end else begin
      if (out_valid && out_take) begin
        automatic int e = int'(out_meta.owner) - SLOTS;
        automatic int job = entry_job[e];
        automatic int row = int'(out_meta.row);
        automatic int quarter = int'(out_meta.quarter);
        automatic bit checked = job_stop_at[job] < 0 && job_error_addr[job] == 0;
        check(entry_busy[e], "quarter of an entry not taken");
        check(job_rows_seen[job] == 4 * row + quarter, $sformatf(
              "job %0d row %0d quarter %0d in order", job, row, quarter));
        check(out_meta.last_row == (row == 8 * job_qtok[job] - 1), "last row flag");
        check(out_meta.out_ptr == job_out[job], "output pointer");
        if (checked) begin
          check(out_meta.ref_max == REF_MAX_W'(expect_max[job][row]), $sformatf(
                "job %0d row %0d M* %0d, expected %0d",
                job,
                row,
                out_meta.ref_max,
                expect_max[job][row]
                ));
          check(out_sum == $realtobits(expect_sum[job][row]), $sformatf(
                "job %0d row %0d sum %h, expected %h",
                job,
                row,
                out_sum,
                $realtobits(
                    expect_sum[job][row]
                )
                ));
          for (int lane = 0; lane < LANES_PER_BEAT; lane++) begin
            automatic int d = 32 * quarter + lane;
            check(out_acc[lane] == $realtobits(expect_acc[job][row][d]), $sformatf(
                  "job %0d row %0d acc %0d %h, expected %h",
                  job,
                  row,
                  d,
                  out_acc[lane],
                  $realtobits(
                      expect_acc[job][row][d]
                  )
                  ));
          end
        end
        job_rows_seen[job]++;
      end
      take_enable <= chance(85);
    end
  end

  initial begin
    if ($test$plusargs("whole")) begin
      rate_ports_whole = 1;
    end
    queue_short_delay = $urandom_range(8000, 2000);
    for (int job = 0; job < JOBS; job++) begin
      job_parts[job] = $urandom_range(9, 2);
      job_qtok[job] = $urandom_range(4, 1);
      job_stop_at[job] = (job % 7 == 3) ? $urandom_range(400, 5) : -1;
      if (job == RATE_JOB || job == LONG_JOB) begin
        job_parts[job] = job == RATE_JOB ? RATE_PARTS : LONG_PARTS;
        job_qtok[job] = 4;
        job_stop_at[job] = -1;
      end else if (job == SHORT_JOB) begin
        job_parts[job] = 2;
        job_qtok[job] = 1;
        job_stop_at[job] = -1;
      end
      job_scratch[job] = REGION_BASE + longint'(job) * REGION_SIZE + 64 * $urandom_range(63);
      job_out[job] = 64'h9_0000_0000 + longint'(job) * 64'h1_0000;
      if (job >= QUEUE_LONG_FIRST && job < QUEUE_SHORT) begin
        job_parts[job] = QUEUE_LONG_PARTS;
        job_qtok[job] = 4;
        job_stop_at[job] = -1;
      end else if (job == QUEUE_SHORT || job == QUEUE_LATE) begin
        job_parts[job] = $urandom_range(7, 2);
        job_qtok[job] = $urandom_range(15 / job_parts[job] > 4 ? 4 : 15 / job_parts[job], 1);
        job_stop_at[job] = -1;
      end else if (job >= ORDER_LONG_FIRST) begin
        job_parts[job] = job < ORDER_SHORT_FIRST ? QUEUE_LONG_PARTS : ORDER_SHORT_PARTS;
        job_qtok[job] = job < ORDER_SHORT_FIRST ? 4 : 2;
        job_stop_at[job] = job == ORDER_LONG_FIRST + 1 ? 6000 : -1;
      end
      job_error_addr[job] = 0;
      job_first_read_at[job] = 0;
      job_last_read_at[job] = 0;
      job_started_at[job] = 0;
      job_rows_seen[job] = 0;
      job_ended[job] = 1'b0;
      job_error_seen[job] = 1'b0;
      last_row_read[job] = 1'b0;
    end
    job_error_addr[5]  = job_scratch[5] + 64 * $urandom_range(17 * job_parts[5] * 8 - 1);
    job_error_addr[11] = job_scratch[11] + 64 * (17 * job_parts[11] * 8 * job_qtok[11] - 1);
    for (int job = 0; job < JOBS; job++) begin
      build_job(job);
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (jobs_ended == JOBS);
    repeat (20) @(posedge clk);

    for (int job = 0; job < JOBS; job++) begin
      check(job_ended[job], $sformatf("job %0d ended", job));
      if (job_error_addr[job] != 0 && job_stop_at[job] < 0) begin
        check(job_error_seen[job], $sformatf("read error of job %0d reported", job));
      end
    end
    $display(
        "tb_comb: %s returns, rate job of %0d partitions and %0d rows: %0d cycles, %.3f beats per cycle",
        rate_ports_whole ? "whole-burst" : "interleaved", RATE_PARTS, 32,
        job_ended_at[RATE_JOB] - job_started_at[RATE_JOB],
        real'(17 * RATE_PARTS * 32 + 32) / real'(job_ended_at[RATE_JOB] - job_started_at[RATE_JOB]));

    // the short job is combined beside the long one and ends long before it
    check(job_started_at[SHORT_JOB] < job_ended_at[LONG_JOB],
          "short job started beside the long one");
    check(job_ended_at[SHORT_JOB] < job_ended_at[LONG_JOB], "short job ended before the long one");
    check(
        4 * (job_ended_at[SHORT_JOB] - job_started_at[SHORT_JOB]) <
              job_ended_at[LONG_JOB] - job_started_at[LONG_JOB],
        "short job combined in less than a quarter of the long job's time");
    $display(
        "tb_comb: long job of %0d partitions and %0d rows: %0d cycles, short job of 2 partitions and 8 rows started %0d cycles later: %0d cycles",
        LONG_PARTS, 32, job_ended_at[LONG_JOB] - job_started_at[LONG_JOB],
        job_started_at[SHORT_JOB] - job_started_at[LONG_JOB],
        job_ended_at[SHORT_JOB] - job_started_at[SHORT_JOB]);

    // Long jobs read one at a time in the order taken, so the first ends in about the time
    // it takes alone, and the short job reads after at most the rest of one turn of it.
    foreach (queue_issued[i]) begin
      if (queue_issued[i].job != QUEUE_SHORT &&
          queue_issued[i].offered_at > job_started_at[QUEUE_SHORT] &&
          queue_issued[i].offered_at < job_first_read_at[QUEUE_SHORT]) begin
        beats_before_short += longint'(queue_issued[i].len);
      end
    end
    for (int job = QUEUE_LONG_FIRST + 1; job < QUEUE_SHORT; job++) begin
      check(job_started_at[job] > job_started_at[job-1], "long jobs taken in order");
      check(job_ended_at[job] > job_ended_at[job-1], $sformatf(
            "long job %0d ended after job %0d", job, job - 1));
      check(job_first_read_at[job] > job_last_read_at[job-1], $sformatf(
            "long job %0d read from cycle %0d, after the last read of job %0d at %0d",
            job,
            job_first_read_at[job],
            job - 1,
            job_last_read_at[job-1]
            ));
    end
    check(job_started_at[QUEUE_SHORT] < job_started_at[QUEUE_SHORT-1],
          "short job taken ahead of the fourth long job");
    check(
        4 * (job_ended_at[QUEUE_LONG_FIRST] - job_started_at[QUEUE_LONG_FIRST]) <
              5 * (job_ended_at[RATE_JOB] - job_started_at[RATE_JOB]),
        "first of four long jobs ends within 1.25 times the time of one alone");
    check(beats_before_short <= 17 * QUEUE_LONG_PARTS + 1, $sformatf(
          "short job read after %0d beats of the long jobs", beats_before_short));
    check(job_first_read_at[QUEUE_SHORT] - job_started_at[QUEUE_SHORT] <= 3000, $sformatf(
          "short job read %0d cycles after its start",
          job_first_read_at[QUEUE_SHORT] - job_started_at[QUEUE_SHORT]
          ));
    check(job_ended_at[QUEUE_SHORT] < job_ended_at[QUEUE_LONG_FIRST],
          "short job ended before the first long job");

    // A short job taken while the first long job reads its last row reads before the second
    // long job, after at most the rest of the first long job's turn.
    foreach (queue_issued[i]) begin
      if (queue_issued[i].job != QUEUE_LATE &&
          queue_issued[i].offered_at > job_started_at[QUEUE_LATE] &&
          queue_issued[i].offered_at < job_first_read_at[QUEUE_LATE]) begin
        beats_before_late += longint'(queue_issued[i].len);
      end
      if (queue_issued[i].job != ORDER_SHORT_FIRST &&
          queue_issued[i].offered_at > job_started_at[ORDER_SHORT_FIRST] &&
          queue_issued[i].offered_at < job_first_read_at[ORDER_SHORT_FIRST]) begin
        beats_before_order += longint'(queue_issued[i].len);
      end
    end
    check(job_started_at[QUEUE_LATE] < job_last_read_at[QUEUE_LONG_FIRST],
          "second short job taken before the last read of the first long job");
    check(job_first_read_at[QUEUE_LATE] < job_first_read_at[QUEUE_LONG_FIRST+1], $sformatf(
          "second short job read from cycle %0d, second long job from cycle %0d",
          job_first_read_at[QUEUE_LATE],
          job_first_read_at[QUEUE_LONG_FIRST+1]
          ));
    check(beats_before_late <= LONG_TURN_BEATS, $sformatf(
          "second short job read after %0d beats of other jobs", beats_before_late));

    // Of two short jobs taken during a turn of the oldest long job, the first reads first,
    // after at most the rest of that turn.
    check(job_first_read_at[ORDER_SHORT_FIRST] < job_first_read_at[ORDER_SHORT_FIRST+1], $sformatf(
          "short job in entry 0 read from cycle %0d, the later one in entry 3 from cycle %0d",
          job_first_read_at[ORDER_SHORT_FIRST],
          job_first_read_at[ORDER_SHORT_FIRST+1]
          ));
    check(beats_before_order <= LONG_TURN_BEATS, $sformatf(
          "short job in entry 0 read after %0d beats of other jobs", beats_before_order));
    check(job_first_read_at[ORDER_LONG_FIRST+1] == 0, "stopped long job read nothing");
    check(job_ended_at[ORDER_LONG_FIRST+1] < job_ended_at[ORDER_LONG_FIRST],
          "stopped long job ended before the older long job");
    $display(
        "tb_comb: four long jobs of %0d partitions and 32 rows ended %0d, %0d, %0d and %0d cycles after the first was taken",
        QUEUE_LONG_PARTS, job_ended_at[QUEUE_LONG_FIRST] - job_started_at[QUEUE_LONG_FIRST],
        job_ended_at[QUEUE_LONG_FIRST+1] - job_started_at[QUEUE_LONG_FIRST],
        job_ended_at[QUEUE_LONG_FIRST+2] - job_started_at[QUEUE_LONG_FIRST],
        job_ended_at[QUEUE_LONG_FIRST+3] - job_started_at[QUEUE_LONG_FIRST]);
    $display(
        "tb_comb: short job of %0d partitions and %0d rows taken %0d cycles after the first long job, first read after %0d cycles and %0d beats of long reads, ended after %0d cycles",
        job_parts[QUEUE_SHORT], 8 * job_qtok[QUEUE_SHORT],
        job_started_at[QUEUE_SHORT] - job_started_at[QUEUE_LONG_FIRST],
        job_first_read_at[QUEUE_SHORT] - job_started_at[QUEUE_SHORT], beats_before_short,
        job_ended_at[QUEUE_SHORT] - job_started_at[QUEUE_SHORT]);
    $display(
        "tb_comb: short job of %0d partitions and %0d rows taken during the last row of the first long job, first read after %0d cycles and %0d beats of other reads",
        job_parts[QUEUE_LATE], 8 * job_qtok[QUEUE_LATE],
        job_first_read_at[QUEUE_LATE] - job_started_at[QUEUE_LATE], beats_before_late);
    $display(
        "tb_comb: two short jobs taken 3 cycles apart during a long turn, first read after %0d and %0d cycles, %0d beats of other reads before the first",
        job_first_read_at[ORDER_SHORT_FIRST] - job_started_at[ORDER_SHORT_FIRST],
        job_first_read_at[ORDER_SHORT_FIRST+1] - job_started_at[ORDER_SHORT_FIRST+1],
        beats_before_order);
    $display("tb_comb: %0d checks passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_comb: FAILED");
    end
    $display("tb_comb: PASSED");
    $finish;
  end

endmodule
