// testbench processes share counters and start from declared values
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
module tb_wb;
  import bza_pkg::*;

  parameter int unsigned ROWS = MAX_ROWS;
  localparam int unsigned SEED_WB = 32'h5742_0001;
  localparam int unsigned SEED_WB_CUT = 32'h5742_0C07;
  localparam int unsigned SEED_WB_READY = 32'h5742_0E11;
  localparam int unsigned RESET_AT = 12000;
  localparam int unsigned WATCHDOG = 600000;
  localparam int unsigned MAX_PARTS = 256;
  localparam longint unsigned REGION_BASE = 64'h1_0000_0000;
  localparam longint unsigned REGION_SIZE = 64'h10_0000;

  import "DPI-C" function int wb_build(
    input int seed,
    input int qtok_limit
  );
  import "DPI-C" function int wb_build_ready(
    input int seed,
    input int qtok_limit
  );
  import "DPI-C" function int wb_job_qtok(input int job);
  import "DPI-C" function int wb_job_read_hold(input int job);
  import "DPI-C" function int wb_job_parts(input int job);
  import "DPI-C" function longint wb_job_out(input int job);
  import "DPI-C" function longint wb_job_scratch(input int job);
  import "DPI-C" function int wb_job_kill_part(input int job);
  import "DPI-C" function int wb_job_abort_delay(input int job);
  import "DPI-C" function int wb_job_abort_read(input int job);
  import "DPI-C" function longint wb_job_write_error(input int job);
  import "DPI-C" function longint wb_job_read_error(input int job);
  import "DPI-C" function int wb_job_write_error_all(input int job);
  import "DPI-C" function void wb_acc(
    input int job,
    input int part,
    input int row,
    input int lane,
    output bit empty,
    output longint value,
    output int exp
  );
  import "DPI-C" function void wb_state(
    input int job,
    input int part,
    input int row,
    output bit empty,
    output int ref_max,
    output int offset,
    output bit sum_empty,
    output longint sum_value,
    output int sum_exp
  );
  import "DPI-C" function void wb_mem_write(
    input longint addr,
    input bit [AXI_DATA_W-1:0] data,
    input bit [AXI_STRB_W-1:0] strb
  );
  import "DPI-C" function void wb_mem_read(
    input longint addr,
    output bit [AXI_DATA_W-1:0] data
  );
  import "DPI-C" function int wb_check_job(input int job);
  import "DPI-C" function void wb_add_operands(
    input int index,
    output longint a,
    output longint b,
    output longint sum
  );
  import "DPI-C" function longint wb_checks_passed();

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $fatal(1, "tb_wb: watchdog expired at cycle %0d", cycle);
    end
  end

  // true with odds of n to 1, or 1 to n
  function automatic bit often(input int unsigned n);
    return $urandom_range(n) != 0;
  endfunction

  function automatic bit seldom(input int unsigned n);
    return $urandom_range(n) == 0;
  endfunction

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_wb: %s (cycle %0d)", what, cycle);
    end
  endfunction

  bza_part_if part_if ();
  bza_drain_if #(.ROWS(ROWS)) drain_if ();
  bza_comb_rd_if scratch_if[NUM_PORTS] ();
  bza_axi_wr_if wr_if ();
  bza_retire_if retire_if ();
  bza_err_if err_if ();
  logic [NUM_JOBS-1:0] job_kill;

  bza_wb #(
      .ROWS(ROWS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .part(part_if),
      .drain(drain_if),
      .comb_rd(scratch_if),
      .result_wr(wr_if),
      .retire(retire_if),
      .err(err_if),
      .job_kill(job_kill)
  );

  // jobs and partitions in issue order
  int jobs;
  int part_job[MAX_PARTS];
  int part_index[MAX_PARTS];
  int parts_total;
  int job_parts[NUM_JOBS];
  int job_qtok[NUM_JOBS];
  longint unsigned job_out[NUM_JOBS];
  longint unsigned job_scratch[NUM_JOBS];
  int job_kill_part[NUM_JOBS];
  int job_abort_delay[NUM_JOBS];
  int job_abort_read[NUM_JOBS];
  longint unsigned job_write_error[NUM_JOBS];
  longint unsigned job_read_error[NUM_JOBS];
  bit job_write_error_all[NUM_JOBS];
  bit job_clean[NUM_JOBS];
  int job_errors_seen[NUM_JOBS];
  bit job_error_expected[NUM_JOBS];
  status_e job_error_status[NUM_JOBS];
  longint unsigned job_error_addr[NUM_JOBS];
  int kill_at[NUM_JOBS];
  int job_read_hold[NUM_JOBS];
  int read_release = 0;
  bit err_hold = 1'b0;

  function automatic int job_of_addr(input longint unsigned addr);
    return int'((addr - REGION_BASE) / REGION_SIZE);
  endfunction

  // scratch records are by row: row r of partition p at 1088 (P r + p)
  function automatic longint unsigned record_addr(input int job, input int part, input int row);
    return job_scratch[job] + 1088 * (longint'(job_parts[job]) * longint'(row) + longint'(part));
  endfunction

  function automatic longint unsigned scratch_bytes(input int job);
    return 1088 * longint'(job_parts[job]) * 8 * job_qtok[job];
  endfunction

  // partition records
  int part_next = 0;
  bit releasing = 1'b0;

  function automatic part_t record_of(input int index);
    automatic int job = part_job[index];
    automatic part_t record = '0;
    record.index = PART_IDX_W'(part_index[index]);
    record.count = PART_CNT_W'(job_parts[job]);
    record.last = part_index[index] == job_parts[job] - 1;
    record.job.job = JOB_W'(job);
    record.job.qtok = QTOK_W'(job_qtok[job]);
    record.job.out_ptr = job_out[job];
    record.job.scratch_ptr = job_scratch[job];
    return record;
  endfunction

  // the first record is offered in the cycle in which reset is released
  always @(posedge clk) begin
    if (!rst_n) begin
      part_if.valid <= releasing;
      part_if.part  <= record_of(0);
    end else begin
      if (part_if.valid && part_if.ready) begin
        part_next++;
        part_if.valid <= 1'b0;
      end
      if (often(3) && (!part_if.valid || part_if.ready) && part_next < parts_total) begin
        part_if.valid <= 1'b1;
        part_if.part  <= record_of(part_next);
      end
    end
  end

  logic first_offer;
  bit   first_checked = 1'b0;

  always @(posedge clk) begin
    first_offer <= releasing;
    if (rst_n && first_offer && !first_checked) begin
      check(part_if.valid && part_if.ready,
            "record offered in the first cycle after reset accepted");
      first_checked = 1'b1;
    end
  end

  // drain sets
  acc_t drain_acc[ROWS][HEAD_DIM];
  row_state_t drain_state[ROWS];
  int drain_next = 0;
  int drain_wait = 0;

  task automatic load_drain(input int job, input int part);
    for (int row = 0; row < ROWS; row++) begin
      bit empty;
      bit sum_empty;
      int ref_max;
      int offset;
      longint sum_value;
      int sum_exp;
      wb_state(job, part, row, empty, ref_max, offset, sum_empty, sum_value, sum_exp);
      drain_state[row].empty = empty;
      drain_state[row].ref_max = REF_MAX_W'(ref_max);
      drain_state[row].offset = OFFSET_W'(offset);
      drain_state[row].sum = '{
          empty: sum_empty,
          value: ACC_W'(sum_value),
          exp: ACC_EXP_W'(sum_exp)
      };
      for (int lane = 0; lane < HEAD_DIM; lane++) begin
        bit acc_empty;
        longint value;
        int exp;
        wb_acc(job, part, row, lane, acc_empty, value, exp);
        drain_acc[row][lane].empty = acc_empty;
        drain_acc[row][lane].value = ACC_W'(value);
        drain_acc[row][lane].exp   = ACC_EXP_W'(exp);
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_if.valid <= 1'b0;
      drain_if.kill  <= 1'b0;
    end else if (drain_if.valid) begin
      if (drain_if.free) begin
        drain_if.valid <= 1'b0;
        drain_next++;
        drain_wait = seldom(3) ? $urandom_range(60) : $urandom_range(4);
      end
    end else if (drain_next < part_next) begin
      if (drain_wait != 0) begin
        drain_wait--;
      end else begin
        automatic int job = part_job[drain_next];
        automatic int part = part_index[drain_next];
        automatic bit kill = job_kill_part[job] >= 0 && part >= job_kill_part[job];
        if (kill) begin
          kill_at[job] = cycle + 1;
        end else begin
          load_drain(job, part);
        end
        if (part == 0 && job_abort_delay[job] >= 0) begin
          kill_at[job] = cycle + job_abort_delay[job];
        end
        drain_if.valid <= 1'b1;
        drain_if.kill <= kill;
        drain_if.tok <= '0;
        drain_if.tok.job <= JOB_W'(job);
        drain_if.tok.last <= 1'b1;
        drain_if.tok.kill <= kill;
      end
    end
  end

  // two-stage drain read that moves with rd_enable
  logic [$clog2(ROWS)-1:0] drain_sel_row;
  logic [QUARTER_W-1:0] drain_sel_quarter;

  always @(posedge clk) begin
    if (drain_if.rd_enable) begin
      drain_sel_row <= drain_if.rd_row;
      drain_sel_quarter <= drain_if.rd_quarter;
      for (int lane = 0; lane < LANES_PER_BEAT; lane++) begin
        drain_if.rd_acc[lane] <= drain_acc[drain_sel_row][LANES_PER_BEAT*drain_sel_quarter+lane];
      end
      drain_if.rd_state <= drain_state[drain_sel_row];
    end
  end

  // aborts and the job queue's reaction to reported errors
  always @(posedge clk) begin
    if (!rst_n) begin
      job_kill <= '0;
    end else begin
      for (int job = 0; job < NUM_JOBS; job++) begin
        if (kill_at[job] >= 0 && cycle == kill_at[job]) begin
          job_kill[job] <= 1'b1;
        end
      end
      if (err_if.valid && err_if.ready) begin
        kill_at[err_if.job] = cycle + 3;
      end
    end
  end

  // error reports
  always @(posedge clk) begin
    if (!rst_n) begin
      err_if.ready <= 1'b0;
    end else begin
      if (err_if.valid && err_if.ready) begin
        automatic int job = int'(err_if.job);
        job_errors_seen[job]++;
        check(job_error_expected[job], $sformatf("error report for job %0d without an error", job));
        check(err_if.status == job_error_status[job], $sformatf("error status of job %0d", job));
        check(err_if.addr == job_error_addr[job], $sformatf(
              "error address of job %0d: %h, expected %h", job, err_if.addr, job_error_addr[job]));
      end
      err_if.ready <= !err_hold && seldom(12);
    end
  end

  function automatic void expect_error(input int job, input status_e status,
                                       input longint unsigned addr);
    if (!job_error_expected[job]) begin
      job_error_expected[job] = 1'b1;
      job_error_status[job] = status;
      job_error_addr[job] = addr;
    end
  endfunction

  // write memory: in-order responses, stalls in phases
  typedef struct {
    longint unsigned addr;
    int len;
    bit error;
    int unsigned due;
  } write_t;
  write_t aw_q[$];
  write_t open_q[$];
  write_t resp_q[$];
  int unsigned w_beat = 0;
  bit stall_phase = 0;

  function automatic bit covers(input longint unsigned start, input int len,
                                input longint unsigned at);
    return at != 0 && at >= start && at < start + 64 * longint'(len);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_if.awready <= 1'b0;
      wr_if.wready  <= 1'b0;
      wr_if.bvalid  <= 1'b0;
    end else begin
      if (cycle % 300 == 0) begin
        stall_phase = seldom(2);
      end
      if (wr_if.awvalid && wr_if.awready) begin
        automatic longint unsigned addr = wr_if.awaddr;
        automatic int len = int'(wr_if.awlen) + 1;
        automatic int job = job_of_addr(addr);
        automatic
        bit
        error = covers(
            addr, len, job_write_error[job]
        ) || (job_write_error_all[job] && addr >= job_write_error[job]);
        check(wr_if.awid == WID_RESULT && wr_if.awsize == 3'd6 && wr_if.awburst == 2'b01,
              "write burst attributes");
        check(addr[5:0] == '0 && (addr >> 12) == (addr + 64 * longint'(len) - 1) >> 12,
              "write burst alignment and 4 KB boundary");
        if (error) begin
          expect_error(job, ST_WRITE_ERROR, addr);
        end
        aw_q.push_back('{addr: addr, len: len, error: error, due: 0});
        open_q.push_back('{addr: addr, len: len, error: error, due: 0});
      end
      if (wr_if.wvalid && wr_if.wready) begin
        if (aw_q.size() == 0) begin
          check(1'b0, "write data before its address");
        end else begin
          wb_mem_write(aw_q[0].addr + 64 * longint'(w_beat), wr_if.wdata, wr_if.wstrb);
          check(wr_if.wlast == (w_beat == aw_q[0].len - 1), "wlast position");
          if (w_beat == aw_q[0].len - 1) begin
            automatic write_t done = aw_q.pop_front();
            done.due = cycle + 20 + $urandom_range(150);
            resp_q.push_back(done);
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end
      if (wr_if.bvalid && wr_if.bready) begin
        void'(resp_q.pop_front());
        void'(open_q.pop_front());
        wr_if.bvalid <= 1'b0;
      end else if (!wr_if.bvalid && resp_q.size() != 0 && resp_q[0].due <= cycle) begin
        wr_if.bvalid <= 1'b1;
        wr_if.bid <= WID_RESULT;
        wr_if.bresp <= resp_q[0].error ? 2'b10 : 2'b00;
      end
      wr_if.awready <= stall_phase ? seldom(7) : often(4);
      // data is taken only for bursts whose address has arrived
      wr_if.wready  <= aw_q.size() != 0 && (stall_phase ? seldom(7) : often(4));
    end
  end

  // no new burst or scratch request of a job some cycles after its kill bit rose
  int kill_seen[NUM_JOBS];
  bit aw_held = 1'b0;
  bit ar_held[NUM_PORTS] = '{default: 1'b0};
  logic [NUM_PORTS-1:0] scratch_ar_valid;
  logic [NUM_PORTS-1:0] scratch_ar_ready;
  logic [ADDR_W-1:0] scratch_ar_addr[NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_scratch_ar
    assign scratch_ar_valid[p] = scratch_if[p].ar_valid;
    assign scratch_ar_ready[p] = scratch_if[p].ar_ready;
    assign scratch_ar_addr[p]  = scratch_if[p].ar_addr;
  end

  always @(posedge clk) begin
    for (int job = 0; job < NUM_JOBS; job++) begin
      if (rst_n && job_kill[job] && kill_seen[job] < 0) begin
        kill_seen[job] = cycle;
      end
    end
    if (rst_n && wr_if.awvalid && !aw_held) begin
      automatic int job = job_of_addr(wr_if.awaddr);
      check(kill_seen[job] < 0 || int'(cycle) - kill_seen[job] < 3, $sformatf(
            "burst of job %0d started %0d cycles after its kill", job, int'(cycle) - kill_seen[job]
            ));
    end
    aw_held = wr_if.awvalid && !wr_if.awready;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rst_n && scratch_ar_valid[p] && !ar_held[p]) begin
        automatic int job = job_of_addr(scratch_ar_addr[p]);
        check(kill_seen[job] < 0 || int'(cycle) - kill_seen[job] < 3, $sformatf(
              "scratch read of job %0d queued %0d cycles after its kill",
              job,
              int'(cycle) - kill_seen[job]
              ));
      end
      ar_held[p] = scratch_ar_valid[p] && !scratch_ar_ready[p];
    end
  end

  // scratch reads of the combiner, answered on every port after a random latency with the
  // beats of different IDs interleaved
  typedef struct {
    longint unsigned addr;
    int beats;
    int beat;
    int id;
    bit error;
    int unsigned due;
  } read_t;
  read_t read_q[NUM_PORTS][$];
  logic [NUM_PORTS-1:0] scratch_beat;

  function automatic bit read_released(input longint unsigned addr);
    return job_read_hold[job_of_addr(addr)] <= read_release;
  endfunction

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_scratch
    assign scratch_beat[p] = scratch_if[p].beat_valid;

    always @(posedge clk) begin
      if (!rst_n) begin
        scratch_if[p].ar_ready   <= 1'b0;
        scratch_if[p].beat_valid <= 1'b0;
      end else begin
        scratch_if[p].beat_valid <= 1'b0;
        if (scratch_if[p].ar_valid && scratch_if[p].ar_ready) begin
          automatic longint unsigned addr = scratch_if[p].ar_addr;
          automatic int beats = int'(scratch_if[p].ar_len) + 1;
          automatic int id = int'(scratch_if[p].ar_id);
          automatic int job = job_of_addr(addr);
          automatic bit error = covers(addr, beats, job_read_error[job]);
          check(
              id >= COMB_ID_BASE && id < COMB_ID_BASE + COMB_PORT_BURSTS &&
                    read_q[p].size() < COMB_PORT_BURSTS,
              "scratch read ID and count");
          foreach (read_q[p][index]) begin
            check(read_q[p][index].id != id, "scratch read ID reused while outstanding");
          end
          check(
              beats <= 32 && addr[5:0] == '0 &&
                    (addr >> 12) == (addr + 64 * longint'(beats) - 1) >> 12,
              "scratch request length, alignment and 4 KB boundary");
          check(
              addr >= job_scratch[job] &&
                addr + 64 * longint'(beats) <= job_scratch[job] + 34816 * longint'(job_parts[job]),
              "scratch request inside the job's partials");
          if (error) begin
            expect_error(job, ST_READ_ERROR, addr);
          end
          if (job_abort_read[job] >= 0 && kill_at[job] < 0) begin
            kill_at[job] = cycle + job_abort_read[job];
          end
          read_q[p].push_back('{addr: addr, beats: beats, beat: 0, id: id, error: error,
                              due: cycle + 10 + $urandom_range(80)});
        end
        if (read_q[p].size() != 0 && often(4)) begin
          automatic int pick = -1;
          foreach (read_q[p][index]) begin
            automatic bit held = !read_released(read_q[p][index].addr);
            if (!held && read_q[p][index].due <= cycle && (pick < 0 || often(1))) begin
              pick = index;
            end
          end
          if (pick >= 0) begin
            automatic bit [AXI_DATA_W-1:0] data;
            wb_mem_read(read_q[p][pick].addr + 64 * longint'(read_q[p][pick].beat), data);
            scratch_if[p].beat_valid <= 1'b1;
            scratch_if[p].beat_id <= AXI_ID_W'(read_q[p][pick].id);
            scratch_if[p].beat_data <= data;
            scratch_if[p].beat_err <= read_q[p][pick].error;
            scratch_if[p].beat_last <= read_q[p][pick].beat == read_q[p][pick].beats - 1;
            read_q[p][pick].beat++;
            if (read_q[p][pick].beat == read_q[p][pick].beats) begin
              read_q[p].delete(pick);
            end
          end
        end
        scratch_if[p].ar_ready <= often(3);
      end
    end
  end

  function automatic int reads_open();
    automatic int open = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      open += read_q[p].size();
    end
    return open;
  endfunction

  // retirements in partition order
  int retire_next = 0;
  int retired = 0;
  int job_retired[NUM_JOBS];
  bit combine_retired[NUM_JOBS];

  function automatic bit overlaps(input longint unsigned start, input longint unsigned size);
    foreach (open_q[index]) begin
      if (open_q[index].addr < start + size && open_q[index].addr + 64 * longint'(open_q[index].len) > start) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit partial_open(input int job, input int part);
    for (int row = 0; row < 8 * job_qtok[job]; row++) begin
      if (overlaps(record_addr(job, part, row), 1088)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit deferred(input int index);
    automatic int job = part_job[index];
    return job_parts[job] > 1 && part_index[index] == job_parts[job] - 1;
  endfunction

  task automatic job_finished(input int job);
    check(!overlaps(job_out[job], 8192 + 128), "job retired with output writes outstanding");
    if (job_clean[job]) begin
      automatic int errors = wb_check_job(job);
      check(errors == 0, $sformatf("job %0d results", job));
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && retire_if.valid) begin
      automatic int job = int'(retire_if.job);
      while (retire_next < parts_total && deferred(
          retire_next
      )) begin
        retire_next++;
      end
      if (retire_next < parts_total && part_job[retire_next] == job) begin
        automatic int part = part_index[retire_next];
        if (job_parts[job] > 1) begin
          check(!partial_open(job, part), "partition retired with partial writes outstanding");
        end
        if (job_parts[job] == 1) begin
          job_finished(job);
        end
        job_retired[job]++;
        retire_next++;
      end else begin
        check(job < jobs && job_parts[job] > 1 && !combine_retired[job], $sformatf(
              "retirement of job %0d out of partition order", job));
        check(job_retired[job] == job_parts[job] - 1, $sformatf(
              "combine of job %0d retired before its other partitions", job));
        check(!partial_open(job, job_parts[job] - 1),
              "last partition retired with partial writes outstanding");
        job_finished(job);
        combine_retired[job] = 1'b1;
      end
      retired++;
      if (retired > parts_total) begin
        check(1'b0, "retirement beyond the last partition");
      end
    end
  end

  // the fp64 adder of the combiner on its own, bit-exact against C doubles
  localparam int unsigned ADDS = 40000;

  logic add_valid;
  logic [63:0] add_a;
  logic [63:0] add_b;
  logic add_out_valid;
  logic [63:0] add_out;
  logic [63:0] add_expect[$];
  int add_index = 0;
  int add_done = 0;

  bza_wb_fpadd u_add (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(add_valid),
      .in_a(add_a),
      .in_b(add_b),
      .out_valid(add_out_valid),
      .out_sum(add_out)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      add_valid <= 1'b0;
      add_expect.delete();
      add_index = 0;
      add_done  = 0;
    end else begin
      add_valid <= 1'b0;
      if (add_index < ADDS) begin
        longint a;
        longint b;
        longint sum;
        wb_add_operands(add_index, a, b, sum);
        add_valid <= 1'b1;
        add_a <= a;
        add_b <= b;
        add_expect.push_back(sum);
        add_index++;
      end
      if (add_out_valid) begin
        automatic logic [63:0] want = add_expect.pop_front();
        check(add_out == want, $sformatf("fp64 add %0d: got %h expected %h", add_done, add_out, want
              ));
        add_done++;
      end
    end
  end

  task automatic load_run(input int seed, input bit ready_list);
    if (ready_list) begin
      jobs = wb_build_ready(seed, ROWS / GROUP_HEADS);
    end else begin
      jobs = wb_build(seed, ROWS / GROUP_HEADS);
    end
    parts_total = 0;
    read_release = 0;
    err_hold = ready_list;
    for (int job = 0; job < NUM_JOBS; job++) begin
      job_read_hold[job] = 0;
    end
    for (int job = 0; job < jobs; job++) begin
      job_qtok[job] = wb_job_qtok(job);
      job_read_hold[job] = wb_job_read_hold(job);
      job_parts[job] = wb_job_parts(job);
      job_out[job] = wb_job_out(job);
      job_scratch[job] = wb_job_scratch(job);
      job_kill_part[job] = wb_job_kill_part(job);
      job_abort_delay[job] = wb_job_abort_delay(job);
      job_abort_read[job] = wb_job_abort_read(job);
      job_write_error[job] = wb_job_write_error(job);
      job_read_error[job] = wb_job_read_error(job);
      job_write_error_all[job] = wb_job_write_error_all(job) != 0;
      job_clean[job] = job_kill_part[job] < 0 && job_abort_delay[job] < 0 && job_abort_read[job] < 0 &&
          job_write_error[job] == 0 && job_read_error[job] == 0;
      for (int part = 0; part < job_parts[job]; part++) begin
        part_job[parts_total]   = job;
        part_index[parts_total] = part;
        parts_total++;
      end
    end
    for (int job = 0; job < NUM_JOBS; job++) begin
      kill_at[job] = -1;
      kill_seen[job] = -1;
      job_errors_seen[job] = 0;
      job_error_expected[job] = 1'b0;
    end
    for (int job = 0; job < NUM_JOBS; job++) begin
      job_retired[job] = 0;
      combine_retired[job] = 1'b0;
    end
    part_next   = 0;
    drain_next  = 0;
    drain_wait  = 0;
    retire_next = 0;
    retired     = 0;
    aw_q.delete();
    open_q.delete();
    resp_q.delete();
    for (int p = 0; p < NUM_PORTS; p++) begin
      read_q[p].delete();
    end
    w_beat = 0;
  endtask

  // progress watchdog
  localparam int unsigned STALL_LIMIT = 10000;

  logic progress;
  int unsigned stall_cycles = 0;

  assign progress = (part_if.valid && part_if.ready) || drain_if.free
      || (wr_if.wvalid && wr_if.wready) || (wr_if.bvalid && wr_if.bready)
      || scratch_beat != '0 || retire_if.valid
      || (err_if.valid && err_if.ready);

  always @(posedge clk) begin
    if (!rst_n || progress) stall_cycles <= 0;
    else stall_cycles <= stall_cycles + 1;
    if (stall_cycles >= STALL_LIMIT) $fatal(1, "tb_wb: no progress for %0d cycles", STALL_LIMIT);
  end

  task automatic check_run_end();
    for (int job = 0; job < jobs; job++) begin
      check(job_errors_seen[job] == int'(job_error_expected[job]), $sformatf(
            "job %0d reported %0d errors, expected %0d",
            job,
            job_errors_seen[job],
            job_error_expected[job]
            ));
      if (job_write_error[job] != 0 || job_read_error[job] != 0) begin
        check(job_error_expected[job], $sformatf("job %0d never hit its injected error", job));
      end
    end
    check(aw_q.size() == 0 && open_q.size() == 0 && reads_open() == 0, "memory models drained");
    check(
        dut.u_comb.u_read.held == '0 && !dut.u_comb.present_full &&
              !dut.u_conv.busy && dut.occupancy == '0,
        "unit idle at the end");
  endtask

  // pops of the ready list with both heads eligible, and two of them in a row
  localparam int unsigned STEP_LIMIT = 100000;

  logic both_popped;

  function automatic bit lists_waiting();
    return err_if.valid && dut.u_ready.listed == 2'b11 && $countones(dut.u_ready.ready) == 3;
  endfunction
  int unsigned both_twice = 0;

  always @(posedge clk) begin
    automatic bit both = rst_n && dut.u_ready.pop && dut.u_ready.short_can && dut.u_ready.long_can;
    if (both && both_popped) begin
      both_twice++;
    end
    both_popped <= both;
  end

  initial begin
    int unsigned step_start;

    void'($urandom(SEED_WB));

    // a first job set, cut by a reset in mid-traffic
    load_run(SEED_WB_CUT, 1'b0);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while (cycle < RESET_AT) begin
      @(posedge clk);
    end
    check(retired > 0 && retired < parts_total, "reset falls in mid-traffic");
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);

    // a second set runs to the end, offered from the first cycle after reset
    load_run(SEED_WB, 1'b0);
    releasing <= 1'b1;
    @(posedge clk);
    releasing <= 1'b0;
    rst_n <= 1'b1;
    while (retired < parts_total || add_done < ADDS) begin
      @(posedge clk);
    end
    repeat (100) @(posedge clk);
    check_run_end();
    check(first_checked, "first cycle after reset observed");
    check(add_done == ADDS, "every fp64 add checked");
    $display("tb_wb: %0d jobs, %0d partitions, %0d cycles", jobs, parts_total, cycle);

    // ready list with a short and a long head eligible at two pops in a row
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    load_run(SEED_WB_READY, 1'b1);
    rst_n <= 1'b1;
    step_start = cycle;
    while (dut.u_ready.alloc_found && cycle - step_start < STEP_LIMIT) begin
      @(posedge clk);
    end
    check(!dut.u_ready.alloc_found, "ready list: every combine entry taken");
    read_release = 1;

    step_start   = cycle;
    while (!(lists_waiting() && !dut.u_ready.alloc_found) && cycle - step_start < STEP_LIMIT) begin
      @(posedge clk);
    end
    check(lists_waiting(), "ready list: three jobs wait in both lists behind a held error report");
    read_release = 2;

    step_start   = cycle;
    while (dut.u_ready.due != '1 && cycle - step_start < STEP_LIMIT) begin
      @(posedge clk);
    end
    check(dut.u_ready.due == '1, "ready list: every combine entry due");
    err_hold = 1'b0;

    while (retired < parts_total) begin
      @(posedge clk);
    end
    repeat (100) @(posedge clk);
    check_run_end();
    check(both_twice != 0, "ready list: both heads eligible at two pops in a row");

    passed += int'(wb_checks_passed());
    $display("tb_wb: ready list, %0d jobs, %0d partitions, %0d cycles", jobs, parts_total, cycle);
    $display("tb_wb: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_wb: failures");
    end
    $finish;
  end

  // nothing is offered in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      check(
          !part_if.ready && !drain_if.free && scratch_ar_valid == '0 &&
            !wr_if.awvalid && !wr_if.wvalid && !wr_if.bready && !retire_if.valid && !err_if.valid,
          "handshake active in reset");
    end
  end

endmodule
