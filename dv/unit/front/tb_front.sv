module tb_front;
  import bza_pkg::*;

  localparam string SEED_NAME = "front-unit-a";
  localparam longint unsigned WATCHDOG_CYCLES = 4_000_000;
  localparam longint unsigned PROGRESS_CYCLES = 20_000;
  localparam int unsigned WAIT_LIMIT = 100_000;

  // register map, typed in from the specification
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CTRL = 12'h004;
  localparam logic [11:0] A_STATUS = 12'h008;
  localparam logic [11:0] A_DESC_BASE_LO = 12'h010;
  localparam logic [11:0] A_DESC_BASE_HI = 12'h014;
  localparam logic [11:0] A_DESC_SIZE = 12'h018;
  localparam logic [11:0] A_DESC_PROD = 12'h01C;
  localparam logic [11:0] A_DESC_CONS = 12'h020;
  localparam logic [11:0] A_CPL_BASE_LO = 12'h030;
  localparam logic [11:0] A_CPL_BASE_HI = 12'h034;
  localparam logic [11:0] A_CPL_SIZE = 12'h038;
  localparam logic [11:0] A_CPL_PROD = 12'h03C;
  localparam logic [11:0] A_CPL_CONS = 12'h040;
  localparam logic [11:0] A_IRQ_STATUS = 12'h050;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h054;
  localparam logic [11:0] A_IRQ_COAL_COUNT = 12'h058;
  localparam logic [11:0] A_IRQ_COAL_TIMER = 12'h05C;
  localparam logic [11:0] A_PART_LEN = 12'h060;
  localparam logic [11:0] A_SOFTMAX_SCALE = 12'h064;
  localparam logic [11:0] A_POOL_BASE_LO = 12'h068;
  localparam logic [11:0] A_POOL_BASE_HI = 12'h06C;
  localparam logic [11:0] A_POOL_PAGES = 12'h070;
  localparam logic [11:0] A_SCALE_BASE_LO = 12'h074;
  localparam logic [11:0] A_SCALE_BASE_HI = 12'h078;
  localparam logic [11:0] A_KV_HEADS = 12'h07C;
  localparam logic [11:0] A_ABORT = 12'h080;
  localparam logic [11:0] A_SEQ_CLEAR = 12'h084;
  localparam logic [11:0] A_ERR_CODE = 12'h100;
  localparam logic [11:0] A_ERR_DESC = 12'h104;
  localparam logic [11:0] A_ERR_ADDR_LO = 12'h108;
  localparam logic [11:0] A_ERR_ADDR_HI = 12'h10C;
  localparam logic [11:0] A_ERR_CLEAR = 12'h110;
  localparam logic [11:0] A_COUNTER = 12'h200;
  localparam logic [11:0] A_SEQ_FAILED = 12'h300;
  localparam logic [11:0] A_JOB_STATUS = 12'h400;

  localparam int unsigned C_OK = 0;
  localparam int unsigned C_FAILED = 1;
  localparam int unsigned C_TOKENS = 2;
  localparam int unsigned C_BUSY = 3;
  localparam int unsigned C_SATURATED = 4;
  localparam int unsigned C_READ_ERRORS = 5;
  localparam int unsigned C_WRITE_ERRORS = 6;
  localparam int unsigned C_ABORTS = 7;

  localparam logic [31:0] IRQ_BIT_COMPLETION = 32'h1;
  localparam logic [31:0] IRQ_BIT_JOB_ERROR = 32'h2;
  localparam logic [31:0] IRQ_BIT_RING_ERROR = 32'h4;

  localparam int unsigned TABLE_ENTRIES = 64;
  localparam int unsigned STATE_RUNNING = 2;
  localparam int unsigned STATE_ENDING = 3;
  localparam int unsigned STATE_DONE = 4;

  // clock, reset and watchdog
  logic clk;
  logic rst_n;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle <= cycle + 1;
      if (cycle >= WATCHDOG_CYCLES) begin
        $display("tb_front: watchdog expired after %0d cycles", cycle);
        $fatal(1, "watchdog");
      end
    end
  end

  // Progress watchdog: while announced descriptors have no record, some grant, response or
  // record must move within PROGRESS_CYCLES, so a hang ends the run at once.
  longint unsigned last_progress;

  always @(posedge clk) begin
    if (!rst_n || announced <= records_acked || (desc_rd.req_valid && desc_rd.req_ready) ||
        (desc_rd.rsp_valid && desc_rd.rsp_ready) || (job_if.valid && job_if.ready) ||
        job_end.valid || append_done_valid || (cpl_wr.awvalid && cpl_wr.awready) ||
        (cpl_wr.bvalid && cpl_wr.bready)) begin
      last_progress <= cycle;
    end else if (cycle - last_progress > PROGRESS_CYCLES) begin
      $display(
          "tb_front: no progress for %0d cycles at cycle %0d (%0d announced, %0d acknowledged)",
          PROGRESS_CYCLES, cycle, announced, records_acked);
      $fatal(1, "progress watchdog");
    end
  end

  // scoring
  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("tb_front: FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  // stimulus generator, seeded from a readable name
  longint unsigned rng_state;

  function automatic void seed_from_name(input string name);
    rng_state = 64'hCBF2_9CE4_8422_2325;
    for (int i = 0; i < name.len(); i++) begin
      rng_state = (rng_state ^ 64'(name[i])) * 64'h0000_0100_0000_01B3;
    end
  endfunction

  function automatic int unsigned urand();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0] ^ rng_state[63:32];
  endfunction

  function automatic int unsigned below(input int unsigned bound);
    return (bound == 0) ? 0 : urand() % bound;
  endfunction

  function automatic int unsigned between(input int unsigned low, input int unsigned high);
    return low + below(high - low + 1);
  endfunction

  function automatic bit chance(input int unsigned percent);
    return below(100) < percent;
  endfunction

  // design under test
  bza_axil_if axil ();
  bza_rd_if desc_rd ();
  bza_axi_wr_if cpl_wr ();
  bza_job_if job_if ();
  bza_jobend_if job_end ();
  bza_err_if err[NUM_ERR_SRC] ();

  logic [NUM_JOBS-1:0] job_kill;
  logic seq_clear_valid;
  logic [SEQ_W-1:0] seq_clear_seq;
  logic [NUM_SEQ-1:0] seq_failed;
  logic [NUM_PORTS-1:0] kv_beat;
  logic append_done_valid;
  logic [JOB_W-1:0] append_done_job;
  logic append_committed;
  logic [31:0] append_saturations;
  logic append_start_valid;
  logic [JOB_W-1:0] append_start_job;
  logic append_failed_valid;
  logic [JOB_W-1:0] append_failed_job;
  logic [NUM_JOBS-1:0] job_dep;
  logic irq;

  bza_front dut (
      .clk(clk),
      .rst_n(rst_n),
      .axil(axil),
      .desc_rd(desc_rd),
      .cpl_wr(cpl_wr),
      .job_out(job_if),
      .job_end(job_end),
      .err(err),
      .job_kill(job_kill),
      .job_dep(job_dep),
      .seq_clear_valid(seq_clear_valid),
      .seq_clear_seq(seq_clear_seq),
      .seq_failed(seq_failed),
      .kv_beat(kv_beat),
      .append_start_valid(append_start_valid),
      .append_start_job(append_start_job),
      .append_done_valid(append_done_valid),
      .append_done_job(append_done_job),
      .append_committed(append_committed),
      .append_saturations(append_saturations),
      .append_failed_valid(append_failed_valid),
      .append_failed_job(append_failed_job),
      .irq(irq)
  );

  // software view of the configuration
  typedef struct {
    logic [63:0] desc_base;
    int unsigned desc_size;
    logic [63:0] cpl_base;
    int unsigned cpl_size;
    int unsigned part_len;
    logic [31:0] softmax_scale;
    logic [63:0] pool_base;
    logic [31:0] pool_pages;
    logic [63:0] scale_base;
    int unsigned kv_heads;
  } sw_cfg_t;

  sw_cfg_t sw;

  typedef struct {
    logic [7:0]  seq;
    logic [7:0]  head;
    logic [7:0]  qtok;
    logic [7:0]  append;
    logic [31:0] len;
    logic [31:0] tag;
    logic [63:0] table_ptr;
    logic [63:0] query_ptr;
    logic [63:0] out_ptr;
    logic [63:0] scratch_ptr;
    logic [63:0] source_ptr;
  } desc_t;

  // what the testbench expects of descriptor n (counted from the last reset)
  typedef struct {
    desc_t d;
    bit valid;
    bit read_error;
    status_e status;
    bit either;
    status_e other_status;
    bit hold;
    bit dependency;
    bit append_report;
    bit reported;
    bit committed;
    logic [31:0] saturations;
    bit done_late;
    bit done_hold;
    bit dep_expected;
    bit started;
    longint unsigned end_cycle;
    longint unsigned done_cycle;
    bit burst_head;
    int burst_job;
    bit dispatched;
    int job;
    bit done;
  } plan_t;

  plan_t plan[int];
  int n_of_index[int];
  int sw_prod;
  int sw_cpl_cons;
  int announced;
  int cpl_cons_seen;
  int posted_count;
  int done_count;
  int end_order[$];
  status_e last_status;
  int seq_last_record[int];
  int records_aw;
  int records_acked;
  longint unsigned last_ack_cycle;

  // expected counter values
  int unsigned count_ok;
  int unsigned count_failed;
  int unsigned count_read_errors;
  int unsigned count_write_errors;
  int unsigned count_aborts;
  int unsigned count_saturated;
  longint unsigned count_kv_beats;

  // descriptor memory behind the read hub
  logic [511:0] desc_mem[longint unsigned];
  bit hub_err_line[longint unsigned];

  typedef struct {
    longint unsigned addr;
    int beats;
    bit [7:0] err;
    longint unsigned due;
  } hub_burst_t;

  hub_burst_t hub_q[$];
  int hub_beat;
  int hub_ready_pct = 80;
  int hub_gap_pct = 10;
  int hub_latency_min = 2;
  int hub_latency_max = 40;
  int fetch_next;
  int fetch_requests;

  function automatic logic [511:0] pack_desc(input desc_t d);
    logic [511:0] bits;
    bits = '0;
    bits[7:0] = d.seq;
    bits[15:8] = d.head;
    bits[23:16] = d.qtok;
    bits[31:24] = d.append;
    bits[63:32] = d.len;
    bits[95:64] = d.tag;
    bits[127:96] = 32'hA5C3_0F81;
    bits[191:128] = d.table_ptr;
    bits[255:192] = d.query_ptr;
    bits[319:256] = d.out_ptr;
    bits[383:320] = d.scratch_ptr;
    bits[447:384] = d.source_ptr;
    bits[511:448] = 64'h1234_5678_9ABC_DEF0;
    return bits;
  endfunction

  function automatic int ring_entries(input int unsigned size_log2);
    return 1 << size_log2;
  endfunction

  function automatic void hub_take_request();
    longint unsigned addr;
    int beats;
    int size;
    int slot;
    bit [7:0] beat_err;
    addr = desc_rd.req_addr;
    beats = int'(desc_rd.req_beats_m1) + 1;
    size = ring_entries(sw.desc_size);
    slot = fetch_next % size;
    beat_err = '0;
    fetch_requests++;
    check(addr == sw.desc_base + 64'(64 * slot), $sformatf(
          "descriptor burst at 0x%0h starts at ring entry %0d", addr, slot));
    check(beats <= 8, "at most 8 descriptors per burst");
    check(slot + beats <= size, "a descriptor burst stays inside the ring");
    check((addr % 4096) + 64 * beats <= 4096, "a descriptor burst stays inside 4 KB");
    check(fetch_next + beats <= announced, "descriptors are read only after their doorbell");
    check(!desc_rd.req_narrow && !desc_rd.req_check, "descriptor reads are wide and unchecked");
    check(fetch_next + beats - records_acked <= TABLE_ENTRIES,
          "descriptors are fetched only into free job table entries");
    plan[fetch_next].burst_head = 1'b1;
    plan[fetch_next].burst_job  = int'(desc_rd.req_job);

    // an error beat fails its own descriptor only
    for (int b = 0; b < beats; b++) begin
      if (hub_err_line.exists((addr >> 6) + 64'(b))) begin
        beat_err[b] = 1'b1;
        plan[fetch_next+b].read_error = 1'b1;
        plan[fetch_next+b].status = ST_READ_ERROR;
      end
    end
    hub_q.push_back('{addr, beats, beat_err, cycle + 64'(between(hub_latency_min, hub_latency_max))
                    });
    fetch_next += beats;
  endfunction

  initial
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        desc_rd.req_ready <= 1'b0;
        desc_rd.rsp_valid <= 1'b0;
        hub_q.delete();
        hub_beat = 0;
      end else begin
        if (desc_rd.req_valid && desc_rd.req_ready) begin
          hub_take_request();
        end
        if (desc_rd.rsp_valid && desc_rd.rsp_ready) begin
          hub_beat++;
          if (hub_beat == hub_q[0].beats) begin
            void'(hub_q.pop_front());
            hub_beat = 0;
          end
        end
        desc_rd.req_ready <= chance(hub_ready_pct);
        if (!(desc_rd.rsp_valid && !desc_rd.rsp_ready)) begin
          if (hub_q.size() != 0 && cycle >= hub_q[0].due && !chance(hub_gap_pct)) begin
            desc_rd.rsp_valid <= 1'b1;
            desc_rd.rsp_data <= desc_mem.exists(
                (hub_q[0].addr >> 6) + 64'(hub_beat)
            ) ? desc_mem[(hub_q[0].addr>>6)+64'(hub_beat)] : '0;
            desc_rd.rsp_err <= hub_q[0].err[hub_beat];
            desc_rd.rsp_last <= hub_beat == hub_q[0].beats - 1;
          end else begin
            desc_rd.rsp_valid <= 1'b0;
          end
        end
      end
    end

  // completion ring memory behind the write arbiter
  typedef struct {
    longint unsigned addr;
    longint unsigned record_addr;
    int k;
  } aw_t;

  typedef struct {
    logic [511:0] data;
    logic [63:0]  strb;
    bit           last;
  } w_t;

  typedef struct {
    longint unsigned addr;
    logic [511:0] data;
    logic [63:0] strb;
    bit err;
    longint unsigned due;
  } b_t;

  aw_t aw_q[$];
  w_t w_q[$];
  b_t b_q[$];
  logic [7:0] cpl_mem[longint unsigned];
  bit cpl_err_record[int];
  longint unsigned aw_cycle[int];
  bit cpl_hold = 1'b0;
  int cpl_ready_pct = 80;
  int b_latency_min = 1;
  int b_latency_max = 20;

  initial
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        cpl_wr.awready <= 1'b0;
        cpl_wr.wready  <= 1'b0;
        cpl_wr.bvalid  <= 1'b0;
        aw_q.delete();
        w_q.delete();
        b_q.delete();
      end else begin
        if (cpl_wr.awvalid && cpl_wr.awready) begin
          int size;
          longint unsigned record_addr;
          size = ring_entries(sw.cpl_size);
          record_addr = sw.cpl_base + 64'(16 * int'(records_aw % size));
          check(
              cpl_wr.awid == 4'd1 && cpl_wr.awlen == 8'd0 && cpl_wr.awsize == 3'd6 &&
                  cpl_wr.awburst == 2'b01,
              "record write is one 64-byte INCR beat with ID 1");
          check(
              cpl_wr.awaddr == (record_addr & ~64'h3F), $sformatf(
              "record %0d written at 0x%0h, expected 0x%0h", records_aw, cpl_wr.awaddr, record_addr
              ));
          check(records_aw < cpl_cons_seen + size,
                "a record is written only while the ring has room");
          aw_q.push_back('{cpl_wr.awaddr, record_addr, records_aw});
          aw_cycle[records_aw] = cycle;
          records_aw++;
        end
        if (cpl_wr.wvalid && cpl_wr.wready) begin
          w_q.push_back('{cpl_wr.wdata, cpl_wr.wstrb, cpl_wr.wlast});
        end
        while (aw_q.size() != 0 && w_q.size() != 0) begin
          aw_t aw;
          w_t  w;
          aw = aw_q.pop_front();
          w  = w_q.pop_front();
          check(w.last, "record beat carries WLAST");
          check(w.strb == (64'hFFFF << (aw.record_addr % 64)), "record strobes cover its 16 bytes");
          b_q.push_back('{aw.addr, w.data, w.strb, cpl_err_record.exists(aw.k),
                        cycle + 64'(between(b_latency_min, b_latency_max))});
        end
        if (cpl_wr.bvalid && cpl_wr.bready) begin
          for (int i = 0; i < 64; i++) begin
            if (b_q[0].strb[i]) begin
              cpl_mem[b_q[0].addr+64'(i)] = b_q[0].data[8*i+:8];
            end
          end
          void'(b_q.pop_front());
          records_acked++;
          last_ack_cycle = cycle;
        end
        cpl_wr.awready <= !cpl_hold && chance(cpl_ready_pct);
        cpl_wr.wready  <= chance(cpl_ready_pct);
        if (b_q.size() != 0 && cycle >= b_q[0].due && !cpl_hold) begin
          cpl_wr.bvalid <= 1'b1;
          cpl_wr.bid <= 4'd1;
          cpl_wr.bresp <= b_q[0].err ? 2'b10 : 2'b00;
        end else begin
          cpl_wr.bvalid <= 1'b0;
        end
      end
    end

  // stand-in scheduler
  typedef struct {
    int n;
    longint unsigned end_at;
    bit hold;
    bit killed;
  } active_t;

  active_t active[int];
  int late_done[$];
  int fail_pulses[$];
  int sched_ready_pct = 80;
  int end_delay_min = 1;
  int end_delay_max = 30;
  int kill_delay_min = 1;
  int kill_delay_max = 8;
  int last_dispatched;

  // the append path reports every append that it took
  task automatic send_append_done(input int n);
    append_done_valid <= 1'b1;
    append_done_job <= JOB_W'(plan[n].job);
    append_committed <= plan[n].committed;
    append_saturations <= plan[n].saturations;
    plan[n].reported   = 1'b1;
    plan[n].done_cycle = cycle;
    count_saturated += plan[n].saturations;
  endtask

  function automatic void sched_accept(input job_t job);
    int n;
    desc_t d;
    if (!n_of_index.exists(int'(job.desc_index))) begin
      check(1'b0, "job from a descriptor that was never posted");
      return;
    end
    n = n_of_index[int'(job.desc_index)];
    d = plan[n].d;
    check(plan[n].valid && !plan[n].read_error, $sformatf(
          "only valid descriptors reach the scheduler (descriptor %0d)", n));
    check(!plan[n].dispatched, "a job reaches the scheduler once");
    check(n > last_dispatched, "jobs reach the scheduler in descriptor order");
    check(!active.exists(int'(job.job)), "a job table entry is not reused while its job runs");
    if (plan[n].burst_head) begin
      check(plan[n].burst_job == int'(job.job), "a burst names the job of its first descriptor");
    end
    check(
        job.seq == d.seq && job.kv_head == d.head && job.qtok == d.qtok[2:0] &&
              job.append == d.append[0] && job.len == d.len[17:0] && job.tag == d.tag,
        "job fields are copied from the descriptor");
    check(
        job.table_ptr == d.table_ptr && job.query_ptr == d.query_ptr &&
              job.out_ptr == d.out_ptr && job.scratch_ptr == d.scratch_ptr &&
              job.source_ptr == d.source_ptr,
        "job pointers are copied from the descriptor");
    check(
        int'(job.cfg.part_len) == sw.part_len && job.cfg.softmax_scale == sw.softmax_scale &&
              job.cfg.pool_base == sw.pool_base && job.cfg.pool_pages == sw.pool_pages &&
              job.cfg.scale_base == sw.scale_base && int'(job.cfg.kv_heads) == sw.kv_heads,
        "configuration is copied into the job at validation");
    plan[n].dispatched = 1'b1;
    plan[n].job = int'(job.job);
    plan[n].started = plan[n].append_report;
    last_dispatched = n;
    active[int'(job.job)] = '{
        n,
        cycle + 64'(between(end_delay_min, end_delay_max)),
        plan[n].hold,
        1'b0
    };
  endfunction

  initial
    forever begin
      int pick;
      int n;
      @(posedge clk);
      if (!rst_n) begin
        job_if.ready <= 1'b0;
        job_end.valid <= 1'b0;
        append_done_valid <= 1'b0;
        append_start_valid <= 1'b0;
        append_failed_valid <= 1'b0;
        active.delete();
        late_done.delete();
        fail_pulses.delete();
      end else begin
        pick = -1;
        append_start_valid  <= 1'b0;
        append_failed_valid <= 1'b0;
        if (job_if.valid && job_if.ready) begin
          sched_accept(job_if.job);
          if (plan[last_dispatched].started) begin
            append_start_valid <= 1'b1;
            append_start_job   <= job_if.job.job;
          end
        end
        if (fail_pulses.size() != 0) begin
          append_failed_valid <= 1'b1;
          append_failed_job   <= JOB_W'(fail_pulses.pop_front());
        end
        foreach (active[j]) begin
          if (job_kill[j] && !active[j].killed) begin
            active[j].killed = 1'b1;
            active[j].end_at = cycle + 64'(between(kill_delay_min, kill_delay_max));
          end
        end
        foreach (active[j]) begin
          if (pick < 0 && (!active[j].hold || active[j].killed) && cycle >= active[j].end_at) begin
            pick = j;
          end
        end
        job_end.valid <= 1'b0;
        append_done_valid <= 1'b0;
        if (late_done.size() != 0 && !plan[late_done[0]].done_hold &&
            cycle >= plan[late_done[0]].done_cycle) begin
          send_append_done(late_done.pop_front());
        end else if (pick >= 0) begin
          n = active[pick].n;
          if (plan[n].append_report && !plan[n].done_late && !plan[n].reported) begin
            send_append_done(n);
          end else begin
            job_end.valid <= 1'b1;
            job_end.job   <= JOB_W'(pick);
            if (plan[n].dependency && !active[pick].killed) begin
              job_end.status <= ST_DEPENDENCY;
              if (plan[n].status == ST_OK) begin
                plan[n].status = ST_DEPENDENCY;
              end
            end else begin
              job_end.status <= ST_OK;
            end
            end_order.push_back(n);
            plan[n].end_cycle = cycle;
            if (plan[n].append_report && !plan[n].reported) begin
              plan[n].done_cycle = cycle + 64'(between(1, 60));
              late_done.push_back(n);
            end
            active.delete(pick);
          end
        end
        job_if.ready <= chance(sched_ready_pct);
      end
    end

  // error reporters
  typedef struct {
    int job;
    status_e status;
    logic [63:0] addr;
  } err_report_t;

  err_report_t err_q[NUM_ERR_SRC][$];

  for (genvar s = 0; s < NUM_ERR_SRC; s++) begin : g_err_source
    initial
      forever begin
        @(posedge clk);
        if (!rst_n) begin
          err[s].valid <= 1'b0;
          err_q[s].delete();
        end else begin
          if (err[s].valid && err[s].ready) begin
            void'(err_q[s].pop_front());
          end
          if (!(err[s].valid && !err[s].ready)) begin
            if (err_q[s].size() != 0) begin
              err[s].valid  <= 1'b1;
              err[s].job    <= JOB_W'(err_q[s][0].job);
              err[s].status <= err_q[s][0].status;
              err[s].addr   <= err_q[s][0].addr;
            end else begin
              err[s].valid <= 1'b0;
            end
          end
        end
      end
  end

  // KV beat pulses
  bit kv_on = 1'b0;

  initial
    forever begin
      logic [NUM_PORTS-1:0] beats;
      @(posedge clk);
      beats = '0;
      if (rst_n && kv_on) begin
        beats = NUM_PORTS'(urand());
      end
      kv_beat <= beats;
      count_kv_beats += longint'($countones(beats));
    end

  // sequence clear pulses
  int seq_clear_pulses;
  logic [SEQ_W-1:0] seq_clear_last;

  initial
    forever begin
      @(posedge clk);
      if (rst_n && seq_clear_valid) begin
        seq_clear_pulses++;
        seq_clear_last = seq_clear_seq;
      end
    end

  // register access; every task starts and ends just after a rising edge
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input int announce = -1,
                           input int cons_update = -1);
    int aw_wait;
    int w_wait;
    bit aw_done;
    bit w_done;
    bit b_seen;
    int guard;
    aw_wait = below(3);
    w_wait  = below(3);
    aw_done = 1'b0;
    w_done  = 1'b0;
    b_seen  = 1'b0;
    guard   = 0;
    axil.awaddr <= addr;
    axil.wdata  <= data;
    axil.wstrb  <= strb;
    forever begin
      axil.awvalid <= !aw_done && aw_wait == 0;
      axil.wvalid  <= !w_done && w_wait == 0;
      @(posedge clk);
      if (axil.awvalid && axil.awready) aw_done = 1'b1;
      if (axil.wvalid && axil.wready) w_done = 1'b1;
      if (aw_wait > 0) aw_wait--;
      if (w_wait > 0) w_wait--;
      if (aw_done && w_done) break;
      guard++;
      if (guard > 1000) begin
        check(1'b0, "register write accepted");
        break;
      end
    end
    axil.awvalid <= 1'b0;
    axil.wvalid  <= 1'b0;
    guard = 0;
    forever begin
      axil.bready <= chance(70);
      @(posedge clk);
      if (axil.bvalid && !b_seen) begin
        b_seen = 1'b1;
        if (announce >= 0) announced = announce;
        if (cons_update >= 0) cpl_cons_seen = cons_update;
      end
      if (axil.bvalid && axil.bready) begin
        check(axil.bresp == 2'b00, "write response is OKAY");
        break;
      end
      guard++;
      if (guard > 1000) begin
        check(1'b0, "register write answered");
        break;
      end
    end
    axil.bready <= 1'b0;
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    int ar_wait;
    bit ar_done;
    int guard;
    ar_wait = below(3);
    ar_done = 1'b0;
    guard = 0;
    data = '0;
    axil.araddr <= addr;
    forever begin
      axil.arvalid <= !ar_done && ar_wait == 0;
      @(posedge clk);
      if (axil.arvalid && axil.arready) ar_done = 1'b1;
      if (ar_wait > 0) ar_wait--;
      if (ar_done) break;
      guard++;
      if (guard > 1000) begin
        check(1'b0, "register read accepted");
        break;
      end
    end
    axil.arvalid <= 1'b0;
    guard = 0;
    forever begin
      axil.rready <= chance(70);
      @(posedge clk);
      if (axil.rvalid && axil.rready) begin
        data = axil.rdata;
        check(axil.rresp == 2'b00, "read response is OKAY");
        break;
      end
      guard++;
      if (guard > 1000) begin
        check(1'b0, "register read answered");
        break;
      end
    end
    axil.rready <= 1'b0;
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value, input string what);
    logic [31:0] data;
    reg_read(addr, data);
    check(data == value, $sformatf(
          "%s: register 0x%03h reads 0x%08h, expected 0x%08h", what, addr, data, value));
  endtask

  task automatic wait_cycles(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // irq leaves a flop, so it shows IRQ_STATUS & IRQ_ENABLE one cycle after they change
  localparam int unsigned IRQ_FLOP_CYCLES = 1;

  task automatic irq_settle();
    wait_cycles(IRQ_FLOP_CYCLES);
  endtask

  // reset and configuration
  task automatic clear_books();
    plan.delete();
    n_of_index.delete();
    end_order.delete();
    desc_mem.delete();
    hub_err_line.delete();
    cpl_mem.delete();
    cpl_err_record.delete();
    aw_cycle.delete();
    seq_last_record.delete();
    sw_prod = 0;
    sw_cpl_cons = 0;
    announced = 0;
    cpl_cons_seen = 0;
    posted_count = 0;
    done_count = 0;
    fetch_next = 0;
    fetch_requests = 0;
    records_aw = 0;
    records_acked = 0;
    last_dispatched = -1;
    count_ok = 0;
    count_failed = 0;
    count_read_errors = 0;
    count_write_errors = 0;
    count_aborts = 0;
    count_saturated = 0;
    count_kv_beats = 0;
    seq_clear_pulses = 0;
  endtask

  task automatic default_knobs();
    hub_ready_pct = 80;
    hub_gap_pct = 10;
    hub_latency_min = 2;
    hub_latency_max = 40;
    cpl_hold = 1'b0;
    cpl_ready_pct = 80;
    b_latency_min = 1;
    b_latency_max = 20;
    sched_ready_pct = 80;
    end_delay_min = 1;
    end_delay_max = 30;
    kill_delay_min = 1;
    kill_delay_max = 8;
  endtask

  task automatic reset_dut(input int low_cycles = 4);
    default_knobs();
    rst_n <= 1'b0;
    axil.awvalid <= 1'b0;
    axil.wvalid <= 1'b0;
    axil.arvalid <= 1'b0;
    axil.bready <= 1'b0;
    axil.rready <= 1'b0;
    kv_on = 1'b0;
    wait_cycles(low_cycles);
    clear_books();
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  function automatic sw_cfg_t default_cfg();
    sw_cfg_t c;
    c.desc_base = 64'h0000_0008_0000_0E00;
    c.desc_size = 5;
    c.cpl_base = 64'h0000_0009_0000_0040;
    c.cpl_size = 4;
    c.part_len = 256;
    c.softmax_scale = 32'h3DB5_04F3;
    c.pool_base = 64'h0000_0010_0000_0000;
    c.pool_pages = 32'd100000;
    c.scale_base = 64'h0000_0011_0000_0040;
    c.kv_heads = 4;
    return c;
  endfunction

  task automatic program_cfg(input sw_cfg_t c);
    sw = c;
    reg_write(A_DESC_BASE_LO, c.desc_base[31:0]);
    reg_write(A_DESC_BASE_HI, c.desc_base[63:32]);
    reg_write(A_DESC_SIZE, 32'(c.desc_size));
    reg_write(A_CPL_BASE_LO, c.cpl_base[31:0]);
    reg_write(A_CPL_BASE_HI, c.cpl_base[63:32]);
    reg_write(A_CPL_SIZE, 32'(c.cpl_size));
    reg_write(A_PART_LEN, 32'(c.part_len));
    reg_write(A_SOFTMAX_SCALE, c.softmax_scale);
    reg_write(A_POOL_BASE_LO, c.pool_base[31:0]);
    reg_write(A_POOL_BASE_HI, c.pool_base[63:32]);
    reg_write(A_POOL_PAGES, c.pool_pages);
    reg_write(A_SCALE_BASE_LO, c.scale_base[31:0]);
    reg_write(A_SCALE_BASE_HI, c.scale_base[63:32]);
    reg_write(A_KV_HEADS, 32'(c.kv_heads));
  endtask

  task automatic start(input sw_cfg_t c);
    reset_dut();
    program_cfg(c);
    reg_write(A_CTRL, 32'h1);
  endtask

  // descriptors
  function automatic bit desc_valid(input desc_t d);
    int unsigned n;
    int unsigned partitions;
    bit scale_ok;
    n = int'(d.qtok[3:0]);
    partitions = (d.len + sw.part_len - 1) / sw.part_len;
    scale_ok = !sw.softmax_scale[31] && sw.softmax_scale[30:23] != 8'h00 &&
        sw.softmax_scale[30:23] != 8'hFF;
    if (n == 0 || n > 4) return 1'b0;
    if (d.len < n || d.len > 131072) return 1'b0;
    if (int'(d.head) >= sw.kv_heads) return 1'b0;
    if (d.table_ptr[5:0] != 0 || d.query_ptr[5:0] != 0 || d.out_ptr[5:0] != 0) return 1'b0;
    if (partitions > 1 && d.scratch_ptr[5:0] != 0) return 1'b0;
    if (d.append[0] && d.source_ptr[5:0] != 0) return 1'b0;
    return scale_ok;
  endfunction

  function automatic logic [63:0] random_ptr(input bit aligned);
    logic [63:0] p;
    p = {16'h0, 16'(urand()), urand()};
    if (aligned) begin
      p[5:0] = '0;
    end else begin
      p[5:0] = 6'(between(1, 63));
    end
    return p;
  endfunction

  function automatic desc_t random_desc();
    desc_t d;
    int unsigned n;
    n = between(1, 4);
    d.seq = 8'(urand());
    d.head = 8'(below(sw.kv_heads));
    d.qtok = {4'(urand()), 4'(n)};
    d.append = {7'(urand()), 1'(urand())};
    if (chance(50)) begin
      d.len = n + below(sw.part_len);
    end else begin
      d.len = between(n, 131072);
    end
    d.tag = urand();
    d.table_ptr = random_ptr(1'b1);
    d.query_ptr = random_ptr(1'b1);
    d.out_ptr = random_ptr(1'b1);
    d.scratch_ptr = random_ptr(d.len > sw.part_len || chance(50));
    d.source_ptr = random_ptr(d.append[0] || chance(50));
    return d;
  endfunction

  typedef struct {
    desc_t d;
    bit hold;
    bit dependency;
    bit append_report;
    bit done_late;
    bit committed;
    logic [31:0] saturations;
  } submit_t;

  submit_t submit_q[$];

  function automatic submit_t plain(input desc_t d);
    submit_t s;
    s.d = d;
    s.hold = 1'b0;
    s.dependency = 1'b0;
    s.append_report = 1'b0;
    s.done_late = 1'b0;
    s.committed = 1'b0;
    s.saturations = '0;
    return s;
  endfunction

  function automatic submit_t random_submit(input int unsigned invalid_pct);
    submit_t s;
    s = plain(random_desc());
    if (chance(invalid_pct)) begin
      s.d.qtok[3:0] = chance(50) ? 4'd0 : 4'(between(5, 15));
    end
    s.dependency = chance(10);
    s.append_report = s.d.append[0] && chance(70);
    s.done_late = chance(50);
    s.committed = chance(80);
    s.saturations = chance(50) ? 32'(below(300)) : 32'd0;
    return s;
  endfunction

  // places one descriptor in the ring; the caller has checked for room
  function automatic int post(input submit_t s);
    plan_t p;
    int n;
    n = sw_prod;
    desc_mem[(sw.desc_base>>6)+64'(n%ring_entries(sw.desc_size))] = pack_desc(s.d);
    p.d = s.d;
    p.valid = desc_valid(s.d);
    p.read_error = 1'b0;
    p.status = p.valid ? ST_OK : ST_DESC_INVALID;
    p.either = 1'b0;
    p.other_status = ST_OK;
    p.hold = s.hold;
    p.dependency = s.dependency;
    p.append_report = s.append_report;
    p.done_late = s.done_late;
    p.done_hold = 1'b0;
    p.dep_expected = 1'b0;
    p.started = 1'b0;
    p.end_cycle = 0;
    p.done_cycle = 0;
    p.reported = 1'b0;
    p.committed = s.committed;
    p.saturations = s.saturations;
    p.burst_head = 1'b0;
    p.burst_job = -1;
    p.dispatched = 1'b0;
    p.job = -1;
    p.done = 1'b0;
    plan[n] = p;
    n_of_index[n%65536] = n;
    sw_prod++;
    posted_count++;
    return n;
  endfunction

  task automatic doorbell();
    reg_write(A_DESC_PROD, 32'(sw_prod % 65536), 4'hF, sw_prod);
  endtask

  task automatic ring_space(output int space);
    logic [31:0] cons;
    int cons_n;
    reg_read(A_DESC_CONS, cons);
    check(cons < 32'h1_0000, "DESC_CONS is a 16-bit index");
    cons_n = sw_prod - ((sw_prod - int'(cons)) & 32'hFFFF);
    space  = ring_entries(sw.desc_size) - (sw_prod - cons_n);
  endtask

  // completion consumer
  task automatic consume(input bit write_cons = 1'b1);
    logic [31:0] prod;
    int prod_n;
    int taken;
    reg_read(A_CPL_PROD, prod);
    check(prod < 32'h1_0000, "CPL_PROD is a 16-bit index");
    prod_n = sw_cpl_cons + ((int'(prod) - sw_cpl_cons) & 32'hFFFF);
    taken  = 0;
    while (sw_cpl_cons < prod_n) begin
      check_record(sw_cpl_cons);
      sw_cpl_cons++;
      taken++;
    end
    if (taken != 0 && write_cons) begin
      reg_write(A_CPL_CONS, 32'(sw_cpl_cons % 65536), 4'hF, -1, sw_cpl_cons);
    end
  endtask

  function automatic void check_record(input int k);
    longint unsigned addr;
    logic [127:0] rec;
    int size;
    int n;
    bit phase;
    status_e st;
    size = ring_entries(sw.cpl_size);
    addr = sw.cpl_base + 64'(16 * int'(k % size));
    for (int i = 0; i < 16; i++) begin
      rec[8*i+:8] = cpl_mem.exists(addr + 64'(i)) ? cpl_mem[addr+64'(i)] : 8'hXX;
    end
    phase = ((k / size) % 2) == 0;
    check(rec[31] == phase, $sformatf("record %0d phase bit", k));
    check(rec[30:25] == '0 && rec[127:96] == '0, $sformatf("record %0d zero fields", k));
    if (!n_of_index.exists(int'(rec[15:0]))) begin
      check(1'b0, $sformatf("record %0d names unknown descriptor %0d", k, rec[15:0]));
      return;
    end
    n = n_of_index[int'(rec[15:0])];
    check(!plan[n].done, $sformatf("descriptor %0d has exactly one record", n));
    st = status_e'(rec[23:16]);
    last_status = st;
    if (plan[n].either) begin
      check(st == plan[n].status || st == plan[n].other_status, $sformatf(
            "descriptor %0d status %0d, expected %0d or %0d",
            n,
            st,
            plan[n].status,
            plan[n].other_status
            ));
    end else begin
      check(st == plan[n].status, $sformatf(
            "descriptor %0d status %0d, expected %0d", n, st, plan[n].status));
    end
    check(rec[63:32] == (plan[n].read_error ? 32'd0 : plan[n].d.tag), $sformatf(
          "descriptor %0d tag", n));
    check(rec[24] == (plan[n].reported && plan[n].committed && !plan[n].dep_expected), $sformatf(
          "descriptor %0d append-committed bit", n));
    check(rec[95:64] == (plan[n].reported ? plan[n].saturations : 32'd0), $sformatf(
          "descriptor %0d saturation count", n));
    if (plan[n].dispatched) begin
      int position[$];
      position = end_order.find_first_index(x) with (x == n);
      check(position.size() != 0, $sformatf("descriptor %0d recorded after its job ended", n));
      if (position.size() != 0) end_order.delete(position[0]);
      check(aw_cycle.exists(k) && aw_cycle[k] > plan[n].end_cycle, $sformatf(
            "descriptor %0d record written after its job end", n));
      if (plan[n].started) begin
        check(plan[n].reported && aw_cycle.exists(k) && aw_cycle[k] > plan[n].done_cycle, $sformatf(
              "descriptor %0d record written after its append_done", n));
      end
    end
    // an older record that comes later is caught by its own check
    if (!plan[n].read_error) begin
      if (seq_last_record.exists(int'(plan[n].d.seq))) begin
        check(seq_last_record[int'(plan[n].d.seq)] < n, $sformatf(
              "descriptor %0d recorded after the later descriptor %0d of its sequence",
              n,
              seq_last_record[int'(plan[n].d.seq)]
              ));
      end
      seq_last_record[int'(plan[n].d.seq)] = n;
    end
    if (st == ST_OK) count_ok++;
    else count_failed++;
    if (st == ST_READ_ERROR) count_read_errors++;
    if (st == ST_WRITE_ERROR) count_write_errors++;
    plan[n].done = 1'b1;
    done_count++;
  endfunction

  // posts everything queued and collects every record
  task automatic pump(input int cycle_limit = 400_000);
    longint unsigned started;
    int space;
    int batch;
    started = cycle;
    while (submit_q.size() != 0 || done_count < posted_count) begin
      if (submit_q.size() != 0) begin
        ring_space(space);
        batch = (space < submit_q.size()) ? space : submit_q.size();
        if (batch > 1) batch = between(1, batch);
        for (int i = 0; i < batch; i++) begin
          void'(post(submit_q.pop_front()));
        end
        if (batch != 0) doorbell();
      end
      consume();
      wait_cycles(between(0, 20));
      if (cycle - started > 64'(cycle_limit)) begin
        check(1'b0, $sformatf("all records arrive (%0d of %0d)", done_count, posted_count));
        break;
      end
    end
  endtask

  task automatic wait_dispatched(input int n, output int job);
    int guard;
    guard = 0;
    while (!plan[n].dispatched && guard < WAIT_LIMIT) begin
      @(posedge clk);
      guard++;
    end
    check(plan[n].dispatched, $sformatf("descriptor %0d reaches the scheduler", n));
    job = plan[n].job;
  endtask

  task automatic wait_all_dispatched(input int first, input int count);
    int job;
    for (int i = 0; i < count; i++) begin
      wait_dispatched(first + i, job);
      check(job >= 0 && job < TABLE_ENTRIES, "job index in range");
    end
  endtask

  task automatic release_job(input int n);
    int job;
    job = plan[n].job;
    if (active.exists(job)) begin
      active[job].hold   = 1'b0;
      active[job].end_at = cycle;
    end
  endtask

  task automatic wait_acked(input int count);
    int guard;
    guard = 0;
    while (records_acked < count && guard < WAIT_LIMIT) begin
      @(posedge clk);
      guard++;
    end
    check(records_acked >= count, $sformatf("%0d records acknowledged", count));
  endtask

  function automatic logic [11:0] counter_addr(input int unsigned index);
    return A_COUNTER + 12'(4 * index);
  endfunction

  task automatic check_counters(input string what);
    expect_reg(counter_addr(C_OK), count_ok, {what, ": OK records"});
    expect_reg(counter_addr(C_FAILED), count_failed, {what, ": failed records"});
    expect_reg(counter_addr(C_TOKENS), 32'(count_kv_beats / 4), {what, ": KV tokens"});
    expect_reg(counter_addr(C_SATURATED), count_saturated, {what, ": saturations"});
    expect_reg(counter_addr(C_READ_ERRORS), count_read_errors, {what, ": read-error records"});
    expect_reg(counter_addr(C_WRITE_ERRORS), count_write_errors, {what, ": write-error records"});
    expect_reg(counter_addr(C_ABORTS), count_aborts, {what, ": aborts"});
  endtask

  task automatic find_entry(input int n, output int entry, output logic [31:0] word);
    logic [31:0] data;
    entry = -1;
    word  = '0;
    for (int j = 0; j < TABLE_ENTRIES; j++) begin
      reg_read(A_JOB_STATUS + 12'(4 * j), data);
      if (data[31] && int'(data[15:0]) == n % 65536) begin
        entry = j;
        word  = data;
      end
    end
  endtask

  `include "tb_front_tests.svh"

  initial begin
    seed_from_name(SEED_NAME);
    rst_n = 1'b0;
    axil.awvalid = 1'b0;
    axil.wvalid = 1'b0;
    axil.arvalid = 1'b0;
    axil.bready = 1'b0;
    axil.rready = 1'b0;
    seq_failed = '0;
    clear_books();
    sw = default_cfg();
    wait_cycles(3);

    test_reset_values();
    test_first_cycle();
    test_traffic_wrap();
    test_table_full();
    test_cpl_ring_full();
    test_coalesce_count();
    test_coalesce_timer();
    test_job_error_irq();
    test_ring_errors();
    test_aborts();
    test_desc_errors();
    test_read_error();
    test_read_error_mid_burst();
    test_err_sources();
    test_ring_reset_enable();
    test_seq_and_counters();
    test_index_wrap();
    test_mid_reset();
    test_record_waits();
    test_dependency_marks();
    test_abort_commit_race();
    test_abort_held_append();
    test_queue_end_order();

    $display("tb_front: finished after %0d cycles", cycle);
    $display("tb_front: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_front failed");
    end
    $finish;
  end

endmodule
