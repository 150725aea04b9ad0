function automatic bit outputs_quiet();
  return !axil.awready && !axil.wready && !axil.arready && !axil.bvalid && !axil.rvalid &&
      !desc_rd.req_valid && !desc_rd.rsp_ready && !cpl_wr.awvalid && !cpl_wr.wvalid &&
      !cpl_wr.bready && !job_if.valid && !irq;
endfunction

// holds reset for some cycles and checks that no port moves meanwhile
task automatic reset_quiet(input int low_cycles);
  rst_n <= 1'b0;
  axil.awvalid <= 1'b0;
  axil.wvalid <= 1'b0;
  axil.arvalid <= 1'b0;
  axil.bready <= 1'b0;
  axil.rready <= 1'b0;
  kv_on = 1'b0;
  for (int i = 0; i < low_cycles; i++) begin
    @(posedge clk);
    check(outputs_quiet(), "no ready, valid or irq while in reset");
    if (i > 0) begin
      check(job_kill == '0, "job_kill clear in reset");
    end
  end
  clear_books();
endtask

// ends reset and presents a write and a read in the first cycle after it
task automatic first_cycle_access(input logic [11:0] write_addr, input logic [31:0] write_data,
                                  input logic [11:0] read_addr, input logic [31:0] read_expect);
  int guard;
  bit b_done;
  bit r_done;
  logic [31:0] data;
  rst_n <= 1'b1;
  axil.awvalid <= 1'b1;
  axil.awaddr <= write_addr;
  axil.wvalid <= 1'b1;
  axil.wdata <= write_data;
  axil.wstrb <= 4'hF;
  axil.arvalid <= 1'b1;
  axil.araddr <= read_addr;
  axil.bready <= 1'b1;
  axil.rready <= 1'b1;
  @(posedge clk);
  check(axil.awready && axil.wready && axil.arready,
        "an access in the first cycle after reset is accepted");
  axil.awvalid <= 1'b0;
  axil.wvalid  <= 1'b0;
  axil.arvalid <= 1'b0;
  b_done = 1'b0;
  r_done = 1'b0;
  data   = '0;
  guard  = 0;
  while (!(b_done && r_done) && guard < 100) begin
    @(posedge clk);
    if (axil.bvalid && axil.bready) b_done = 1'b1;
    if (axil.rvalid && axil.rready) begin
      r_done = 1'b1;
      data   = axil.rdata;
    end
    guard++;
  end
  axil.bready <= 1'b0;
  axil.rready <= 1'b0;
  check(b_done && r_done, "first-cycle accesses complete");
  check(data == read_expect, $sformatf(
        "first-cycle read returns the reset value (0x%08h, expected 0x%08h)", data, read_expect));
  expect_reg(write_addr, write_data, "first-cycle write took effect");
endtask

task automatic restart_rings(input int unsigned desc_size, input int unsigned cpl_size);
  logic [31:0] data;
  int guard;
  reg_write(A_CTRL, 32'h0);
  guard = 0;
  data  = '0;
  while (data != 32'h1 && guard < 1000) begin
    reg_read(A_STATUS, data);
    guard++;
  end
  check(data == 32'h1, "block goes idle");
  reg_write(A_CTRL, 32'h2);
  sw.desc_size = desc_size;
  sw.cpl_size  = cpl_size;
  reg_write(A_DESC_SIZE, 32'(desc_size));
  reg_write(A_CPL_SIZE, 32'(cpl_size));
  plan.delete();
  n_of_index.delete();
  end_order.delete();
  seq_last_record.delete();
  sw_prod = 0;
  sw_cpl_cons = 0;
  announced = 0;
  cpl_cons_seen = 0;
  posted_count = 0;
  done_count = 0;
  fetch_next = 0;
  records_aw = 0;
  records_acked = 0;
  last_dispatched = -1;
  reg_write(A_CTRL, 32'h1);
endtask

task automatic set_traffic(input int percent);
  hub_ready_pct   = percent;
  cpl_ready_pct   = percent;
  sched_ready_pct = percent;
endtask

task automatic test_reset_values();
  logic [31:0] value;
  $display("tb_front: register reset values and access types");
  reset_dut();

  expect_reg(A_ID, 32'h425A_4131, "ID");
  expect_reg(A_CTRL, 32'h0, "CTRL reset");
  expect_reg(A_STATUS, 32'h1, "STATUS reset");
  expect_reg(A_DESC_BASE_LO, 32'h0, "DESC_BASE_LO reset");
  expect_reg(A_DESC_BASE_HI, 32'h0, "DESC_BASE_HI reset");
  expect_reg(A_DESC_SIZE, 32'h1, "DESC_SIZE reset");
  expect_reg(A_DESC_PROD, 32'h0, "DESC_PROD reset");
  expect_reg(A_DESC_CONS, 32'h0, "DESC_CONS reset");
  expect_reg(A_CPL_BASE_LO, 32'h0, "CPL_BASE_LO reset");
  expect_reg(A_CPL_BASE_HI, 32'h0, "CPL_BASE_HI reset");
  expect_reg(A_CPL_SIZE, 32'h1, "CPL_SIZE reset");
  expect_reg(A_CPL_PROD, 32'h0, "CPL_PROD reset");
  expect_reg(A_CPL_CONS, 32'h0, "CPL_CONS reset");
  expect_reg(A_IRQ_STATUS, 32'h0, "IRQ_STATUS reset");
  expect_reg(A_IRQ_ENABLE, 32'h0, "IRQ_ENABLE reset");
  expect_reg(A_IRQ_COAL_COUNT, 32'h1, "IRQ_COAL_COUNT reset");
  expect_reg(A_IRQ_COAL_TIMER, 32'h0, "IRQ_COAL_TIMER reset");
  expect_reg(A_PART_LEN, 32'd4096, "PART_LEN reset");
  expect_reg(A_SOFTMAX_SCALE, 32'h3DB5_04F3, "SOFTMAX_SCALE reset");
  expect_reg(A_POOL_BASE_LO, 32'h0, "POOL_BASE_LO reset");
  expect_reg(A_POOL_BASE_HI, 32'h0, "POOL_BASE_HI reset");
  expect_reg(A_POOL_PAGES, 32'h0, "POOL_PAGES reset");
  expect_reg(A_SCALE_BASE_LO, 32'h0, "SCALE_BASE_LO reset");
  expect_reg(A_SCALE_BASE_HI, 32'h0, "SCALE_BASE_HI reset");
  expect_reg(A_KV_HEADS, 32'h1, "KV_HEADS reset");
  expect_reg(A_ABORT, 32'h0, "ABORT reads zero");
  expect_reg(A_SEQ_CLEAR, 32'h0, "SEQ_CLEAR reads zero");
  expect_reg(A_ERR_CODE, 32'h0, "ERR_CODE reset");
  expect_reg(A_ERR_DESC, 32'h0, "ERR_DESC reset");
  expect_reg(A_ERR_ADDR_LO, 32'h0, "ERR_ADDR_LO reset");
  expect_reg(A_ERR_ADDR_HI, 32'h0, "ERR_ADDR_HI reset");
  expect_reg(A_ERR_CLEAR, 32'h0, "ERR_CLEAR reads zero");
  for (int i = 0; i < 8; i++) begin
    expect_reg(A_COUNTER + 12'(4 * i), 32'h0, "counter reset");
    expect_reg(A_SEQ_FAILED + 12'(4 * i), 32'h0, "SEQ_FAILED reset");
  end
  for (int j = 0; j < TABLE_ENTRIES; j++) begin
    expect_reg(A_JOB_STATUS + 12'(4 * j), 32'h0, "JOB_STATUS reset");
  end
  // unlisted addresses read zero and ignore writes
  begin
    logic [11:0] unlisted[16];
    unlisted = '{
        12'h00C,
        12'h024,
        12'h02C,
        12'h044,
        12'h04C,
        12'h088,
        12'h0FC,
        12'h114,
        12'h1FC,
        12'h220,
        12'h2FC,
        12'h320,
        12'h3FC,
        12'h500,
        12'h800,
        12'hFFC
    };
    for (int i = 0; i < 16; i++) begin
      reg_write(unlisted[i], urand());
      expect_reg(unlisted[i], 32'h0, "unlisted address reads zero");
    end
  end

  // RW registers read back within their fields
  begin
    logic [11:0] rw_addr[14];
    logic [31:0] rw_mask[14];
    rw_addr = '{
        A_DESC_BASE_LO,
        A_DESC_BASE_HI,
        A_CPL_BASE_LO,
        A_CPL_BASE_HI,
        A_CPL_CONS,
        A_IRQ_ENABLE,
        A_IRQ_COAL_COUNT,
        A_IRQ_COAL_TIMER,
        A_SOFTMAX_SCALE,
        A_POOL_BASE_LO,
        A_POOL_BASE_HI,
        A_POOL_PAGES,
        A_SCALE_BASE_LO,
        A_SCALE_BASE_HI
    };
    rw_mask = '{
        32'hFFFF_FFC0,
        32'hFFFF_FFFF,
        32'hFFFF_FFC0,
        32'hFFFF_FFFF,
        32'h0000_FFFF,
        32'h0000_0007,
        32'h0000_FFFF,
        32'h00FF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_F800,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFC0,
        32'hFFFF_FFFF
    };
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 14; i++) begin
        value = (round == 0) ? 32'hFFFF_FFFF : (round == 1) ? 32'h0 : urand();
        reg_write(rw_addr[i], value);
        expect_reg(rw_addr[i], value & rw_mask[i], "RW register reads back");
      end
    end
  end

  // byte strobes
  reg_write(A_SOFTMAX_SCALE, 32'h1122_3344);
  reg_write(A_SOFTMAX_SCALE, 32'hAABB_CCDD, 4'b0101);
  expect_reg(A_SOFTMAX_SCALE, 32'h11BB_33DD, "byte strobes select the bytes written");
  reg_write(A_POOL_PAGES, 32'h0000_0000);
  reg_write(A_POOL_PAGES, 32'hFFFF_FFFF, 4'b0000);
  expect_reg(A_POOL_PAGES, 32'h0, "a write without strobes changes nothing");
  reg_write(A_POOL_PAGES, 32'h8765_4321, 4'b1000);
  expect_reg(A_POOL_PAGES, 32'h8700_0000, "top byte alone");

  // fields with a legal range
  reg_write(A_DESC_SIZE, 32'd15);
  expect_reg(A_DESC_SIZE, 32'd15, "DESC_SIZE 15");
  reg_write(A_DESC_SIZE, 32'd0);
  expect_reg(A_DESC_SIZE, 32'd15, "DESC_SIZE 0 ignored");
  reg_write(A_DESC_SIZE, 32'd16);
  expect_reg(A_DESC_SIZE, 32'd15, "DESC_SIZE 16 ignored");
  reg_write(A_DESC_SIZE, 32'd1);
  expect_reg(A_DESC_SIZE, 32'd1, "DESC_SIZE 1");
  reg_write(A_CPL_SIZE, 32'd9);
  expect_reg(A_CPL_SIZE, 32'd9, "CPL_SIZE 9");
  reg_write(A_CPL_SIZE, 32'h0001_0003);
  expect_reg(A_CPL_SIZE, 32'd9, "CPL_SIZE out of range ignored");
  reg_write(A_PART_LEN, 32'd16);
  expect_reg(A_PART_LEN, 32'd16, "PART_LEN 16");
  reg_write(A_PART_LEN, 32'd131072);
  expect_reg(A_PART_LEN, 32'd131072, "PART_LEN 131072");
  reg_write(A_PART_LEN, 32'd24);
  expect_reg(A_PART_LEN, 32'd131072, "PART_LEN 24 ignored");
  reg_write(A_PART_LEN, 32'd0);
  expect_reg(A_PART_LEN, 32'd131072, "PART_LEN 0 ignored");
  reg_write(A_PART_LEN, 32'd131088);
  expect_reg(A_PART_LEN, 32'd131072, "PART_LEN 131088 ignored");
  reg_write(A_PART_LEN, 32'd4096);
  reg_write(A_KV_HEADS, 32'd255);
  expect_reg(A_KV_HEADS, 32'd255, "KV_HEADS 255");
  reg_write(A_KV_HEADS, 32'd0);
  expect_reg(A_KV_HEADS, 32'd255, "KV_HEADS 0 ignored");
  reg_write(A_KV_HEADS, 32'd256);
  expect_reg(A_KV_HEADS, 32'd255, "KV_HEADS 256 ignored");
  reg_write(A_KV_HEADS, 32'd3);
  expect_reg(A_KV_HEADS, 32'd3, "KV_HEADS 3");

  // read-only and write-only registers
  reg_write(A_ID, 32'h0);
  expect_reg(A_ID, 32'h425A_4131, "ID ignores writes");
  reg_write(A_STATUS, 32'h0);
  expect_reg(A_STATUS, 32'h1, "STATUS ignores writes");
  reg_write(A_DESC_CONS, 32'h5);
  expect_reg(A_DESC_CONS, 32'h0, "DESC_CONS ignores writes");
  reg_write(A_CPL_PROD, 32'h5);
  expect_reg(A_CPL_PROD, 32'h0, "CPL_PROD ignores writes");
  reg_write(A_ERR_CODE, 32'h5);
  expect_reg(A_ERR_CODE, 32'h0, "ERR_CODE ignores writes");
  reg_write(A_COUNTER, 32'h5);
  expect_reg(A_COUNTER, 32'h0, "counters ignore writes");
  reg_write(A_SEQ_FAILED, 32'h5);
  expect_reg(A_SEQ_FAILED, 32'h0, "SEQ_FAILED ignores writes");
  reg_write(A_JOB_STATUS + 12'h10, 32'h8000_0001);
  expect_reg(A_JOB_STATUS + 12'h10, 32'h0, "JOB_STATUS ignores writes");
  reg_write(A_IRQ_STATUS, 32'h7);
  expect_reg(A_IRQ_STATUS, 32'h0, "IRQ_STATUS cannot be set by software");

  // ENABLE reads back and RING_RESET reads zero
  reg_write(A_DESC_BASE_LO, 32'h0000_0040);
  reg_write(A_CPL_BASE_HI, 32'h0000_0012);
  reg_write(A_CTRL, 32'h3);
  expect_reg(A_CTRL, 32'h1, "CTRL reads ENABLE only");

  // ring registers are locked while ENABLE is set, the rest are not
  reg_write(A_DESC_BASE_LO, 32'h0000_1000);
  reg_write(A_DESC_SIZE, 32'd4);
  reg_write(A_CPL_BASE_HI, 32'h0000_0077);
  reg_write(A_CPL_SIZE, 32'd5);
  reg_write(A_PART_LEN, 32'd512);
  expect_reg(A_DESC_BASE_LO, 32'h0000_0040, "DESC_BASE_LO locked while enabled");
  expect_reg(A_DESC_SIZE, 32'd1, "DESC_SIZE locked while enabled");
  expect_reg(A_CPL_BASE_HI, 32'h0000_0012, "CPL_BASE_HI locked while enabled");
  expect_reg(A_CPL_SIZE, 32'd9, "CPL_SIZE locked while enabled");
  expect_reg(A_PART_LEN, 32'd512, "PART_LEN writable while enabled");
  reg_write(A_CTRL, 32'h0);
  reg_write(A_DESC_SIZE, 32'd4);
  expect_reg(A_DESC_SIZE, 32'd4, "DESC_SIZE writable once disabled");
endtask

task automatic test_first_cycle();
  $display("tb_front: reset and access in the first cycle after reset");
  @(posedge clk);
  reset_quiet(5);
  first_cycle_access(A_IRQ_COAL_TIMER, 32'h0012_3456, A_PART_LEN, 32'd4096);
  reset_quiet(3);
  first_cycle_access(A_CPL_CONS, 32'h0000_BEEF, A_ID, 32'h425A_4131);
  expect_reg(A_IRQ_COAL_TIMER, 32'h0, "reset clears IRQ_COAL_TIMER");
endtask

task automatic test_traffic_wrap();
  sw_cfg_t c;
  $display("tb_front: random traffic, wrap of both rings");
  c = default_cfg();
  c.desc_size = 5;
  c.cpl_size = 2;
  start(c);
  set_traffic(70);
  hub_latency_min = 2;
  hub_latency_max = 60;
  b_latency_min = 1;
  b_latency_max = 30;
  kv_on = 1'b1;
  for (int i = 0; i < 200; i++) begin
    submit_q.push_back(random_submit(10));
  end
  pump();
  expect_reg(A_DESC_CONS, 32'd200, "DESC_CONS after 200 descriptors");
  expect_reg(A_CPL_PROD, 32'd200, "CPL_PROD after 200 records");

  restart_rings(1, 1);
  for (int i = 0; i < 40; i++) begin
    submit_q.push_back(random_submit(10));
  end
  pump();
  kv_on = 1'b0;
  wait_cycles(4);
  expect_reg(A_STATUS, 32'h1, "idle after traffic");
  check_counters("random traffic");
  set_traffic(80);
endtask

task automatic test_table_full();
  sw_cfg_t c;
  logic [31:0] data;
  bit seen[int];
  $display("tb_front: full job table");
  c = default_cfg();
  c.desc_size = 7;
  c.cpl_size = 7;
  start(c);
  for (int i = 0; i < 100; i++) begin
    submit_t s;
    s = plain(random_desc());
    s.hold = 1'b1;
    void'(post(s));
  end
  doorbell();
  wait_cycles(2000);
  check(fetch_next == TABLE_ENTRIES, $sformatf(
        "fetch stops at a full table (%0d fetched)", fetch_next));
  expect_reg(A_DESC_CONS, 32'd64, "DESC_CONS stops at 64");
  expect_reg(A_STATUS, 32'h0, "not idle");
  for (int j = 0; j < TABLE_ENTRIES; j++) begin
    reg_read(A_JOB_STATUS + 12'(4 * j), data);
    check(data[31] && int'(data[26:24]) == STATE_RUNNING && data[23:16] == 8'h0, $sformatf(
          "JOB_STATUS%0d shows a running job (0x%08h)", j, data));
    seen[int'(data[15:0])] = 1'b1;
  end
  for (int n = 0; n < TABLE_ENTRIES; n++) begin
    check(seen.exists(n), $sformatf("descriptor %0d is in the table", n));
  end
  wait_cycles(500);
  check(fetch_next == TABLE_ENTRIES, "fetch stays stopped");
  foreach (plan[n]) begin
    plan[n].hold = 1'b0;
    if (plan[n].dispatched) release_job(n);
  end
  pump();
  check(fetch_next == 100, "every descriptor fetched once the table drains");
endtask

task automatic test_cpl_ring_full();
  sw_cfg_t c;
  logic [31:0] data;
  int waiting;
  $display("tb_front: full completion ring");
  c = default_cfg();
  c.cpl_size = 2;
  start(c);
  for (int i = 0; i < 12; i++) begin
    void'(post(plain(random_desc())));
  end
  doorbell();
  wait_cycles(3000);
  check(records_aw == 4 && records_acked == 4, $sformatf(
        "only four records written into a ring of four (%0d)", records_aw));
  expect_reg(A_CPL_PROD, 32'd4, "CPL_PROD stops at the ring size");
  waiting = 0;
  for (int j = 0; j < TABLE_ENTRIES; j++) begin
    reg_read(A_JOB_STATUS + 12'(4 * j), data);
    if ((data & 32'hFF00_0000) == 32'h8000_0000 + 32'(STATE_DONE << 24)) waiting++;
  end
  check(waiting == 8, $sformatf("eight ended jobs wait for room (%0d)", waiting));
  consume(1'b0);
  wait_cycles(500);
  check(records_aw == 4, "no record is written before CPL_CONS moves");
  reg_write(A_CPL_CONS, 32'd2, 4'hF, -1, 2);
  wait_cycles(500);
  check(records_aw == 6, "two records follow two freed slots");
  reg_write(A_CPL_CONS, 32'(sw_cpl_cons), 4'hF, -1, sw_cpl_cons);
  pump();
  check(records_aw == 12, "every record written once");
endtask

task automatic post_held(input int count, output int first);
  first = sw_prod;
  for (int i = 0; i < count; i++) begin
    submit_t s;
    s = plain(random_desc());
    s.d.len = 32'd100;
    s.hold = 1'b1;
    void'(post(s));
  end
  doorbell();
endtask

task automatic test_coalesce_count();
  int first;
  bit expect_irq;
  $display("tb_front: interrupt coalescing by count");
  start(default_cfg());
  b_latency_min = 1;
  b_latency_max = 10;
  reg_write(A_IRQ_ENABLE, IRQ_BIT_COMPLETION);
  reg_write(A_IRQ_COAL_COUNT, 32'd3);
  post_held(9, first);
  wait_all_dispatched(first, 9);
  check(!irq, "no interrupt before any record");
  for (int i = 0; i < 7; i++) begin
    release_job(first + i);
    wait_acked(i + 1);
    @(posedge clk);
    irq_settle();
    expect_irq = ((i + 1) % 3) == 0;
    check(irq == expect_irq, $sformatf("irq after record %0d is %0d", i + 1, expect_irq));
    if (expect_irq) begin
      expect_reg(A_IRQ_STATUS, IRQ_BIT_COMPLETION, "COMPLETION set by count");
      reg_write(A_IRQ_STATUS, IRQ_BIT_COMPLETION);
      irq_settle();
      check(!irq, "W1C clears COMPLETION");
    end else begin
      wait_cycles(50);
      check(!irq, "no interrupt below the count");
    end
  end

  // a count of 0 acts as 1; the seventh record is still uncounted
  reg_write(A_IRQ_COAL_COUNT, 32'd0);
  release_job(first + 7);
  wait_acked(8);
  @(posedge clk);
  irq_settle();
  check(irq, "count 0 interrupts on the next record");
  reg_write(A_IRQ_STATUS, 32'hFFFF_FFFF);
  irq_settle();
  check(!irq, "cleared");
  release_job(first + 8);
  wait_acked(9);
  @(posedge clk);
  irq_settle();
  check(irq, "count 0 interrupts on every record");
  reg_write(A_IRQ_STATUS, IRQ_BIT_COMPLETION);
  pump();
endtask

task automatic test_coalesce_timer();
  int first;
  longint unsigned first_ack;
  int guard;
  $display("tb_front: interrupt coalescing by timer");
  start(default_cfg());
  b_latency_min = 1;
  b_latency_max = 1;
  reg_write(A_IRQ_ENABLE, IRQ_BIT_COMPLETION);
  reg_write(A_IRQ_COAL_COUNT, 32'd100);
  reg_write(A_IRQ_COAL_TIMER, 32'd40);
  post_held(5, first);
  wait_all_dispatched(first, 5);

  // one record: COMPLETION exactly 40 cycles after its response, and irq from its flop
  release_job(first);
  wait_acked(1);
  first_ack = last_ack_cycle;
  while (cycle - first_ack <= 41 + IRQ_FLOP_CYCLES) begin
    @(posedge clk);
    if (cycle - first_ack <= 40 + IRQ_FLOP_CYCLES) begin
      check(!irq, $sformatf("timer: no interrupt %0d cycles after the record", cycle - first_ack));
    end else begin
      check(irq, "timer: interrupt 40 cycles after the record");
    end
  end
  reg_write(A_IRQ_STATUS, IRQ_BIT_COMPLETION);

  // the timer runs from the first uncounted record
  release_job(first + 1);
  wait_acked(2);
  first_ack = last_ack_cycle;
  release_job(first + 2);
  wait_acked(3);
  check(last_ack_cycle - first_ack < 40, "second record inside the window");
  guard = 0;
  while (!irq && guard < 200) begin
    @(posedge clk);
    guard++;
  end
  check(cycle - first_ack == 41 + IRQ_FLOP_CYCLES, $sformatf(
        "timer counts from the first record (%0d)", cycle - first_ack));
  reg_write(A_IRQ_STATUS, IRQ_BIT_COMPLETION);
  wait_cycles(100);
  check(!irq, "both records were covered by one interrupt");

  // the count can fire first, and resets the timer
  reg_write(A_IRQ_COAL_COUNT, 32'd2);
  release_job(first + 3);
  wait_acked(4);
  wait_cycles(5);
  check(!irq, "one record of two");
  release_job(first + 4);
  wait_acked(5);
  @(posedge clk);
  irq_settle();
  check(irq, "count reached before the timer");
  reg_write(A_IRQ_STATUS, IRQ_BIT_COMPLETION);
  wait_cycles(80);
  check(!irq, "timer restarted with the count");
  pump();
endtask

task automatic test_job_error_irq();
  submit_t s;
  int guard;
  $display("tb_front: JOB_ERROR interrupt");
  start(default_cfg());
  b_latency_min = 60;
  b_latency_max = 60;
  reg_write(A_IRQ_ENABLE, IRQ_BIT_JOB_ERROR);
  reg_write(A_IRQ_COAL_COUNT, 32'd100);
  s = plain(random_desc());
  s.d.qtok = 8'h00;
  void'(post(s));
  doorbell();
  guard = 0;
  while (records_aw == 0 && guard < 2000) begin
    @(posedge clk);
    guard++;
  end
  while (guard < 4000) begin
    @(posedge clk);
    check(!irq, "no interrupt before the record's write response");
    if (cpl_wr.bvalid && cpl_wr.bready) break;
    guard++;
  end
  @(posedge clk);
  irq_settle();
  check(irq, "JOB_ERROR right after the failed record's response");
  expect_reg(A_IRQ_STATUS, IRQ_BIT_JOB_ERROR, "JOB_ERROR alone, COMPLETION still coalescing");
  reg_write(A_IRQ_STATUS, IRQ_BIT_JOB_ERROR);
  irq_settle();
  check(!irq, "JOB_ERROR cleared");
  void'(post(plain(random_desc())));
  doorbell();
  pump();
  wait_cycles(10);
  check(!irq, "an OK record raises no JOB_ERROR");
  expect_reg(A_IRQ_STATUS, 32'h0, "no status bit for an OK record below the count");
endtask

task automatic test_ring_errors();
  sw_cfg_t c;
  logic [31:0] data;
  $display("tb_front: doorbell overflow and record write errors");
  c = default_cfg();
  c.desc_size = 2;
  start(c);
  reg_write(A_IRQ_ENABLE, IRQ_BIT_RING_ERROR);
  reg_write(A_DESC_PROD, 32'd5);
  @(posedge clk);
  irq_settle();
  check(irq, "a doorbell past the ring size raises RING_ERROR");
  expect_reg(A_DESC_PROD, 32'd0, "an overflowing doorbell is ignored");
  wait_cycles(200);
  check(fetch_requests == 0, "nothing fetched after an ignored doorbell");
  reg_write(A_IRQ_STATUS, IRQ_BIT_RING_ERROR);
  irq_settle();
  check(!irq, "RING_ERROR cleared");
  for (int i = 0; i < 4; i++) begin
    void'(post(plain(random_desc())));
  end
  doorbell();
  @(posedge clk);
  irq_settle();
  check(!irq, "a doorbell of exactly the ring size is legal");
  pump();
  reg_write(A_DESC_PROD, 32'd3);
  @(posedge clk);
  irq_settle();
  check(irq, "a doorbell behind the consumer raises RING_ERROR");
  expect_reg(A_DESC_PROD, 32'd4, "and is ignored");
  reg_write(A_IRQ_STATUS, IRQ_BIT_RING_ERROR);

  // a record write error still advances CPL_PROD
  cpl_err_record[records_aw] = 1'b1;
  reg_write(A_IRQ_ENABLE, IRQ_BIT_RING_ERROR | IRQ_BIT_JOB_ERROR);
  void'(post(plain(random_desc())));
  doorbell();
  wait_acked(5);
  @(posedge clk);
  irq_settle();
  check(irq, "a record write error raises RING_ERROR");
  expect_reg(A_IRQ_STATUS, IRQ_BIT_RING_ERROR | IRQ_BIT_COMPLETION,
             "RING_ERROR and COMPLETION, no JOB_ERROR for an OK job");
  reg_read(A_CPL_PROD, data);
  check(data == 32'd5, "CPL_PROD advances past a failed record write");
  pump();
  reg_write(A_IRQ_STATUS, IRQ_BIT_RING_ERROR);
endtask

task automatic wait_kill(input int job, input string what);
  int guard;
  check(job >= 0 && job < TABLE_ENTRIES, "job index in range");
  guard = 0;
  while (!job_kill[job] && guard < 20) begin
    @(posedge clk);
    guard++;
  end
  check(job_kill[job], what);
endtask

task automatic expect_error_log(input status_e code, input int n, input logic [63:0] addr,
                                input string what);
  expect_reg(A_ERR_CODE, 32'(code), {what, ": ERR_CODE"});
  expect_reg(A_ERR_DESC, 32'(n % 65536), {what, ": ERR_DESC"});
  expect_reg(A_ERR_ADDR_LO, addr[31:0], {what, ": ERR_ADDR_LO"});
  expect_reg(A_ERR_ADDR_HI, addr[63:32], {what, ": ERR_ADDR_HI"});
endtask

task automatic test_aborts();
  sw_cfg_t c;
  desc_t d;
  int first;
  int job;
  int entry;
  int guard;
  int n;
  logic [31:0] word;
  $display("tb_front: abort before and after commit");

  // a running job
  start(default_cfg());
  reg_write(A_ERR_CLEAR, 32'h0);
  post_held(3, first);
  wait_all_dispatched(first, 3);
  job = plan[first+1].job;
  reg_write(A_ABORT, 32'(first + 1));
  plan[first+1].status = ST_ABORTED;
  count_aborts++;
  wait_kill(job, "abort sets the job's kill bit");
  check(job_kill == (NUM_JOBS'(1) << job), "only the aborted job is killed");
  expect_error_log(ST_ABORTED, first + 1, 64'h0, "abort logged");

  // an unknown index
  reg_write(A_ABORT, 32'h7777);
  wait_cycles(5);
  check(job_kill == '0 || job_kill == (NUM_JOBS'(1) << job), "unknown index kills nothing");
  release_job(first);
  release_job(first + 2);
  pump();
  check_counters("abort of a running job");

  // an ended job still waiting for room in the completion ring
  c = default_cfg();
  c.cpl_size = 1;
  start(c);
  for (int i = 0; i < 3; i++) begin
    void'(post(plain(random_desc())));
  end
  doorbell();
  wait_cycles(1500);
  check(records_acked == 2 && end_order.size() == 3, "two records written, one job waiting");
  n = end_order[2];
  find_entry(n, entry, word);
  check(entry >= 0 && int'(word[26:24]) == STATE_DONE, $sformatf(
        "waiting job shows state done (0x%08h)", word));
  reg_write(A_ABORT, 32'(n));
  plan[n].status = ST_ABORTED;
  count_aborts++;
  pump();

  // a record already selected for writing
  cpl_hold = 1'b1;
  n = post(plain(random_desc()));
  doorbell();
  guard = 0;
  while (!cpl_wr.awvalid && guard < 2000) begin
    @(posedge clk);
    guard++;
  end
  check(cpl_wr.awvalid, "record selected");
  reg_write(A_ABORT, 32'(n));
  wait_cycles(20);
  cpl_hold = 1'b0;
  pump();

  // a job whose descriptor is still being read
  hub_latency_min = 3000;
  hub_latency_max = 3000;
  d = random_desc();
  d.append[0] = 1'b0;
  n = post(plain(d));
  doorbell();
  guard = 0;
  while (fetch_next <= n && guard < 2000) begin
    @(posedge clk);
    guard++;
  end
  reg_write(A_ABORT, 32'(n));
  plan[n].status = ST_ABORTED;
  plan[n].valid  = 1'b0;
  count_aborts++;
  find_entry(n, entry, word);
  check(entry >= 0 && word[23:16] == 8'(ST_ABORTED) && int'(word[26:24]) == STATE_ENDING, $sformatf(
        "job in fetch shows ending and ABORTED (0x%08h)", word));
  pump();
  hub_latency_min = 2;
  hub_latency_max = 40;

  // a failed job keeps its first status while a stuck record holds its own back
  post_held(1, first);
  wait_dispatched(first, job);
  cpl_hold = 1'b1;
  void'(post(plain(random_desc())));
  doorbell();
  guard = 0;
  while (!cpl_wr.awvalid && guard < 2000) begin
    @(posedge clk);
    guard++;
  end
  err_q[ERR_SRC_WALK].push_back('{job, ST_TABLE_FAULT, 64'h0000_0010_0000_2000});
  plan[first].status = ST_TABLE_FAULT;
  wait_kill(job, "fault kills the job");
  wait_cycles(20);
  reg_write(A_ABORT, 32'(first));
  count_aborts++;
  find_entry(first, entry, word);
  check(entry == job && word[23:16] == 8'(ST_TABLE_FAULT) && int'(word[26:24]) == STATE_DONE,
        $sformatf("failed job keeps TABLE_FAULT after an abort (0x%08h)", word));
  cpl_hold = 1'b0;
  pump();
  check_counters("aborts");
endtask

task automatic post_case(input desc_t d, input bit expect_valid, input string what);
  int n;
  check(desc_valid(d) == expect_valid, {"testbench rule agrees for ", what});
  n = post(plain(d));
  plan[n].valid = expect_valid;
  plan[n].status = expect_valid ? ST_OK : ST_DESC_INVALID;
endtask

function automatic desc_t base_desc();
  desc_t d;
  d = random_desc();
  d.head = 8'd3;
  d.qtok = 8'h01;
  d.append = 8'h00;
  d.len = 32'd100;
  d.scratch_ptr[5:0] = 6'h21;
  d.source_ptr[5:0] = 6'h11;
  return d;
endfunction

task automatic test_desc_errors();
  desc_t d;
  int first;
  logic [31:0] bad_scales[7];
  logic [31:0] good_scales[3];
  $display("tb_front: descriptor errors");
  start(default_cfg());
  reg_write(A_ERR_CLEAR, 32'h0);
  first = sw_prod;

  d = base_desc();
  d.qtok = 8'h00;
  post_case(d, 1'b0, "qtok 0");
  d = base_desc();
  d.qtok = 8'h05;
  post_case(d, 1'b0, "qtok 5");
  d = base_desc();
  d.qtok = 8'h0F;
  post_case(d, 1'b0, "qtok 15");
  d = base_desc();
  d.qtok = 8'hF4;
  d.len = 32'd4;
  post_case(d, 1'b1, "qtok 4 with high bits set, len 4");
  d = base_desc();
  d.qtok = 8'h04;
  d.len = 32'd3;
  post_case(d, 1'b0, "len below qtok");
  d = base_desc();
  d.len = 32'd0;
  post_case(d, 1'b0, "len 0");
  d = base_desc();
  d.len = 32'd131072;
  d.scratch_ptr[5:0] = 6'h0;
  post_case(d, 1'b1, "len 131072");
  d = base_desc();
  d.len = 32'd131073;
  d.scratch_ptr[5:0] = 6'h0;
  post_case(d, 1'b0, "len 131073");
  d = base_desc();
  d.len = 32'hFFFF_FFFF;
  d.scratch_ptr[5:0] = 6'h0;
  post_case(d, 1'b0, "len 0xFFFFFFFF");
  d = base_desc();
  d.len = 32'h0004_0010;
  d.scratch_ptr[5:0] = 6'h0;
  post_case(d, 1'b0, "len aliasing a small value in 18 bits");
  d = base_desc();
  d.head = 8'd4;
  post_case(d, 1'b0, "kv_head equal to KV_HEADS");
  d = base_desc();
  d.head = 8'd255;
  post_case(d, 1'b0, "kv_head 255");
  d = base_desc();
  d.table_ptr[5:0] = 6'h20;
  post_case(d, 1'b0, "table_ptr misaligned");
  d = base_desc();
  d.query_ptr[0] = 1'b1;
  post_case(d, 1'b0, "query_ptr misaligned");
  d = base_desc();
  d.out_ptr[3] = 1'b1;
  post_case(d, 1'b0, "out_ptr misaligned");
  d = base_desc();
  d.len = 32'd256;
  post_case(d, 1'b1, "scratch_ptr misaligned, one partition");
  d = base_desc();
  d.len = 32'd257;
  post_case(d, 1'b0, "scratch_ptr misaligned, two partitions");
  d = base_desc();
  d.len = 32'd257;
  d.scratch_ptr[5:0] = 6'h0;
  post_case(d, 1'b1, "scratch_ptr aligned, two partitions");
  d = base_desc();
  d.append = 8'h01;
  post_case(d, 1'b0, "source_ptr misaligned with append");
  d = base_desc();
  d.append = 8'hFE;
  post_case(d, 1'b1, "source_ptr misaligned, append bit clear");
  d = base_desc();
  d.append = 8'h03;
  d.source_ptr[5:0] = 6'h0;
  post_case(d, 1'b1, "append with aligned source_ptr");
  doorbell();
  pump();
  expect_error_log(ST_DESC_INVALID, first, 64'h0, "first descriptor error logged");

  // KV_HEADS is taken at validation
  reg_write(A_KV_HEADS, 32'd8);
  sw.kv_heads = 8;
  d = base_desc();
  d.head = 8'd5;
  post_case(d, 1'b1, "kv_head 5 of 8");
  doorbell();
  pump();

  // SOFTMAX_SCALE must be a positive normal value
  bad_scales = '{
      32'h0000_0000,
      32'h8000_0000,
      32'hBDB5_04F3,
      32'h0040_0000,
      32'h7F80_0000,
      32'h7FC0_0000,
      32'hFF80_0000
  };
  good_scales = '{32'h0080_0000, 32'h7F7F_FFFF, 32'h3F80_0000};
  for (int i = 0; i < 7; i++) begin
    reg_write(A_SOFTMAX_SCALE, bad_scales[i]);
    sw.softmax_scale = bad_scales[i];
    post_case(base_desc(), 1'b0, $sformatf("softmax scale 0x%08h", bad_scales[i]));
    doorbell();
    pump();
  end
  for (int i = 0; i < 3; i++) begin
    reg_write(A_SOFTMAX_SCALE, good_scales[i]);
    sw.softmax_scale = good_scales[i];
    post_case(base_desc(), 1'b1, $sformatf("softmax scale 0x%08h", good_scales[i]));
    doorbell();
    pump();
  end
  check_counters("descriptor errors");
endtask

task automatic test_read_error();
  int first_error;
  $display("tb_front: descriptor read error");
  start(default_cfg());
  reg_write(A_ERR_CLEAR, 32'h0);
  hub_err_line[(sw.desc_base>>6)+2] = 1'b1;
  for (int i = 0; i < 6; i++) begin
    void'(post(plain(random_desc())));
  end
  doorbell();
  pump();
  first_error = -1;
  for (int n = 0; n < 6; n++) begin
    if (plan[n].read_error && first_error < 0) first_error = n;
  end
  check(first_error == 2, "only the failing descriptor read is reported");
  expect_error_log(ST_READ_ERROR, first_error, sw.desc_base + 64'(64 * first_error),
                   "descriptor read error logged with its address");

  // later descriptors in the same ring entries are read again normally
  hub_err_line.delete();
  for (int i = 0; i < 40; i++) begin
    submit_q.push_back(plain(random_desc()));
  end
  pump();
  check_counters("descriptor read error");
endtask

task automatic test_read_error_mid_burst();
  int first;
  $display("tb_front: descriptor read error in the middle of a burst");
  start(default_cfg());
  reg_write(A_ERR_CLEAR, 32'h0);
  hub_ready_pct = 100;
  first = post(plain(random_desc()));
  hub_err_line[(sw.desc_base>>6)+64'((first+1)%ring_entries(sw.desc_size))] = 1'b1;
  void'(post(plain(random_desc())));
  void'(post(plain(random_desc())));
  doorbell();
  pump();
  check(plan[first].burst_head && !plan[first+1].burst_head && !plan[first+2].burst_head,
        "the three descriptors are fetched in one burst");
  check(!plan[first].read_error && plan[first+1].read_error && !plan[first+2].read_error,
        "only the middle descriptor of the burst fails");
  expect_error_log(ST_READ_ERROR, first + 1,
                   sw.desc_base + 64'(64 * ((first + 1) % ring_entries(sw.desc_size))),
                   "middle descriptor read error logged with its address");
  hub_err_line.delete();
  hub_ready_pct = 80;
  check_counters("descriptor read error in a burst");
endtask

task automatic test_err_sources();
  int first;
  int job;
  int other;
  int entry;
  logic [31:0] word;
  status_e source_status[NUM_ERR_SRC];
  logic [63:0] addr;
  bit has_addr;
  $display("tb_front: errors from every source");
  start(default_cfg());
  source_status = '{
      ST_TABLE_FAULT,
      ST_QUERY_INVALID,
      ST_READ_ERROR,
      ST_WRITE_ERROR,
      ST_SOURCE_INVALID
  };
  kill_delay_min = 1000;
  kill_delay_max = 1000;
  for (int s = 0; s < NUM_ERR_SRC; s++) begin
    reg_write(A_ERR_CLEAR, 32'h0);
    post_held(2, first);
    wait_dispatched(first, job);
    wait_dispatched(first + 1, other);
    addr = {16'h0, 16'(urand()), urand()};
    err_q[s].push_back('{job, source_status[s], addr});
    plan[first].status = source_status[s];
    wait_kill(job, $sformatf("error from source %0d kills the job", s));
    check(other >= 0 && other < TABLE_ENTRIES && !job_kill[other], "the other job is not killed");
    find_entry(first, entry, word);
    check(entry == job && word[23:16] == 8'(source_status[s]) && int'(word[26:24]) == STATE_ENDING,
          $sformatf("JOB_STATUS shows an ending job with the error (0x%08h)", word));
    has_addr = source_status[s] inside {ST_TABLE_FAULT, ST_SCALE_FAULT, ST_READ_ERROR,
                                        ST_WRITE_ERROR};
    expect_error_log(source_status[s], first, has_addr ? addr : 64'h0, $sformatf(
                     "error from source %0d logged", s));
    release_job(first + 1);
    pump();
  end
  kill_delay_min = 1;
  kill_delay_max = 8;

  // two sources in one cycle, either may win
  post_held(1, first);
  wait_dispatched(first, job);
  err_q[ERR_SRC_WALK].push_back('{job, ST_SCALE_FAULT, 64'h40});
  err_q[ERR_SRC_WB].push_back('{job, ST_WRITE_ERROR, 64'h80});
  plan[first].status = ST_SCALE_FAULT;
  plan[first].either = 1'b1;
  plan[first].other_status = ST_WRITE_ERROR;
  pump();

  // a later error does not replace the first
  reg_write(A_ERR_CLEAR, 32'h0);
  post_held(1, first);
  wait_dispatched(first, job);
  err_q[ERR_SRC_FETCH].push_back('{job, ST_READ_ERROR, 64'h1000});
  @(posedge clk);
  err_q[ERR_SRC_APPEND].push_back('{job, ST_SOURCE_INVALID, 64'h0});
  plan[first].status = ST_READ_ERROR;
  pump();
  expect_error_log(ST_READ_ERROR, first, 64'h1000, "first error kept in the log");

  // the log holds until ERR_CLEAR
  post_held(1, first);
  wait_dispatched(first, job);
  err_q[ERR_SRC_QUERY].push_back('{job, ST_QUERY_INVALID, 64'h0});
  plan[first].status = ST_QUERY_INVALID;
  pump();
  expect_reg(A_ERR_CODE, 32'(ST_READ_ERROR), "log keeps the first failure");
  reg_write(A_ERR_CLEAR, 32'h0);
  expect_error_log(ST_OK, 0, 64'h0, "ERR_CLEAR empties the log");
  check_counters("error sources");
endtask

task automatic test_ring_reset_enable();
  int first;
  logic [31:0] data;
  int guard;
  $display("tb_front: ENABLE, RING_RESET and IDLE");
  start(default_cfg());
  reg_write(A_CTRL, 32'h0);
  for (int i = 0; i < 3; i++) begin
    void'(post(plain(random_desc())));
  end
  doorbell();
  wait_cycles(300);
  check(fetch_requests == 0, "no fetch while ENABLE is clear");
  expect_reg(A_DESC_CONS, 32'h0, "DESC_CONS holds while disabled");
  reg_write(A_CTRL, 32'h1);
  pump();

  reg_write(A_CTRL, 32'h3);
  expect_reg(A_DESC_PROD, 32'd3, "RING_RESET ignored while enabled");
  expect_reg(A_CPL_PROD, 32'd3, "CPL_PROD kept");

  post_held(1, first);
  wait_all_dispatched(first, 1);
  reg_write(A_CTRL, 32'h0);
  reg_write(A_CTRL, 32'h2);
  expect_reg(A_DESC_PROD, 32'd4, "RING_RESET ignored while not idle");
  expect_reg(A_STATUS, 32'h0, "not idle with a running job");
  release_job(first);
  pump();
  guard = 0;
  data  = '0;
  while (data != 32'h1 && guard < 100) begin
    reg_read(A_STATUS, data);
    guard++;
  end
  check(data == 32'h1, "idle once every record is acknowledged");
  reg_write(A_CTRL, 32'h2);
  expect_reg(A_DESC_PROD, 32'h0, "RING_RESET clears DESC_PROD");
  expect_reg(A_DESC_CONS, 32'h0, "RING_RESET clears DESC_CONS");
  expect_reg(A_CPL_PROD, 32'h0, "RING_RESET clears CPL_PROD");
  expect_reg(A_CPL_CONS, 32'h0, "RING_RESET clears CPL_CONS");
  restart_rings(3, 3);
  for (int i = 0; i < 20; i++) begin
    submit_q.push_back(random_submit(0));
  end
  pump();
  check_counters("ring reset");
endtask

task automatic test_seq_and_counters();
  logic [NUM_SEQ-1:0] flags;
  logic [31:0] busy_a;
  logic [31:0] busy_b;
  int first;
  $display("tb_front: SEQ_FAILED, SEQ_CLEAR and counters");
  start(default_cfg());
  for (int i = 0; i < NUM_SEQ / 32; i++) begin
    flags[32*i+:32] = urand();
  end
  seq_failed = flags;
  for (int i = 0; i < NUM_SEQ / 32; i++) begin
    expect_reg(A_SEQ_FAILED + 12'(4 * i), flags[32*i+:32], "SEQ_FAILED shows the flags");
  end
  seq_failed = '0;

  reg_write(A_SEQ_CLEAR, 32'h0000_01A5);
  wait_cycles(3);
  check(seq_clear_pulses == 1 && seq_clear_last == 8'hA5, "SEQ_CLEAR gives one pulse");
  reg_write(A_SEQ_CLEAR, 32'hFFFF_FF5A, 4'b0001);
  wait_cycles(3);
  check(seq_clear_pulses == 2 && seq_clear_last == 8'h5A, "SEQ_CLEAR with one strobe");

  reg_read(counter_addr(C_BUSY), busy_a);
  wait_cycles(50);
  reg_read(counter_addr(C_BUSY), busy_b);
  check(busy_a == busy_b, "busy counter holds while idle");
  post_held(1, first);
  wait_all_dispatched(first, 1);
  reg_read(counter_addr(C_BUSY), busy_a);
  wait_cycles(50);
  reg_read(counter_addr(C_BUSY), busy_b);
  check(busy_b - busy_a >= 50, "busy counter runs while a job is in the table");
  release_job(first);
  pump();

  kv_on = 1'b1;
  wait_cycles(777);
  kv_on = 1'b0;
  wait_cycles(3);
  for (int i = 0; i < 30; i++) begin
    submit_q.push_back(random_submit(20));
  end
  pump();
  check_counters("counters");
endtask

task automatic test_index_wrap();
  sw_cfg_t c;
  $display("tb_front: 16-bit index wrap");
  c = default_cfg();
  c.desc_size = 9;
  c.cpl_size = 9;
  start(c);
  set_traffic(100);
  hub_latency_min = 2;
  hub_latency_max = 10;
  b_latency_min   = 1;
  b_latency_max   = 4;
  end_delay_min   = 1;
  end_delay_max   = 4;
  for (int i = 0; i < 66000; i++) begin
    submit_q.push_back(plain(random_desc()));
  end
  pump(2_000_000);
  expect_reg(A_DESC_PROD, 32'(66000 % 65536), "DESC_PROD wrapped");
  expect_reg(A_DESC_CONS, 32'(66000 % 65536), "DESC_CONS wrapped");
  expect_reg(A_CPL_PROD, 32'(66000 % 65536), "CPL_PROD wrapped");
  check_counters("index wrap");
endtask

task automatic test_mid_reset();
  int guard;
  $display("tb_front: reset in mid-traffic");
  start(default_cfg());
  hub_latency_min = 20;
  hub_latency_max = 80;
  b_latency_min = 10;
  b_latency_max = 40;
  kv_on = 1'b1;
  for (int i = 0; i < 30; i++) begin
    void'(post(random_submit(10)));
  end
  doorbell();
  guard = 0;
  while (!(hub_q.size() != 0 && b_q.size() != 0) && guard < 5000) begin
    @(posedge clk);
    guard++;
  end
  check(hub_q.size() != 0 && b_q.size() != 0, "reads and record writes in flight at reset");
  reset_quiet(6);
  first_cycle_access(A_IRQ_ENABLE, 32'h5, A_DESC_PROD, 32'h0);
  expect_reg(A_DESC_CONS, 32'h0, "DESC_CONS after reset");
  expect_reg(A_CPL_PROD, 32'h0, "CPL_PROD after reset");
  expect_reg(A_STATUS, 32'h1, "idle after reset");
  expect_reg(A_IRQ_STATUS, 32'h0, "IRQ_STATUS after reset");
  for (int j = 0; j < TABLE_ENTRIES; j += 9) begin
    expect_reg(A_JOB_STATUS + 12'(4 * j), 32'h0, "table empty after reset");
  end
  check_counters("after reset");
  check(job_kill == '0, "no job killed after reset");

  program_cfg(default_cfg());
  reg_write(A_CTRL, 32'h1);
  hub_latency_min = 2;
  hub_latency_max = 40;
  b_latency_min   = 1;
  b_latency_max   = 20;
  for (int i = 0; i < 40; i++) begin
    submit_q.push_back(random_submit(10));
  end
  pump();
  kv_on = 1'b0;
  wait_cycles(3);
  check_counters("traffic after reset");
endtask

// append jobs and record order
function automatic submit_t seq_submit(input logic [7:0] seq, input bit append, input bit hold);
  submit_t s;
  s = plain(base_desc());
  s.d.seq = seq;
  s.d.append = {7'h0, append};
  s.d.source_ptr[5:0] = 6'h0;
  s.hold = hold;
  s.append_report = append;
  s.committed = append;
  s.saturations = append ? 32'(between(1, 9)) : 32'd0;
  return s;
endfunction

task automatic wait_ended(input int n);
  int guard;
  guard = 0;
  while (plan[n].end_cycle == 0 && guard < WAIT_LIMIT) begin
    @(posedge clk);
    guard++;
  end
  check(plan[n].end_cycle != 0, $sformatf("descriptor %0d ends", n));
endtask

task automatic test_record_waits();
  int first_append;
  int younger;
  int other;
  longint unsigned released;
  $display("tb_front: records wait for append_done and for their sequence");
  start(default_cfg());

  // the append report comes long after the job end
  first_append = post(seq_submit(20, 1'b1, 1'b0));
  plan[first_append].done_late = 1'b1;
  plan[first_append].done_hold = 1'b1;
  younger = post(seq_submit(20, 1'b0, 1'b0));
  other = post(seq_submit(21, 1'b0, 1'b0));
  doorbell();
  wait_ended(first_append);
  wait_ended(younger);
  wait_ended(other);
  wait_acked(1);
  wait_cycles(300);
  check(records_aw == 1, $sformatf("only the other sequence's record is written (%0d)", records_aw
        ));
  consume();
  check(plan[other].done && !plan[first_append].done && !plan[younger].done,
        "the job of another sequence passes the waiting append");
  released = cycle;
  plan[first_append].done_hold = 1'b0;
  pump();
  check(plan[first_append].done_cycle >= released, "append_done sent after the release");

  // random lengths of append reports over a few sequences
  for (int i = 0; i < 120; i++) begin
    submit_t s;
    s = seq_submit(8'(between(0, 3)), chance(60), 1'b0);
    s.done_late = chance(60);
    s.committed = s.append_report && chance(80);
    if (chance(5)) s.d.qtok[3:0] = 4'd0;
    submit_q.push_back(s);
  end
  end_delay_max = 80;
  pump();
  check_counters("record order");
endtask

task automatic test_dependency_marks();
  int older;
  int failing;
  int younger_append;
  int younger_ended;
  int other;
  int n_list[5];
  logic [NUM_JOBS-1:0] expect_dep;
  int guard;
  $display("tb_front: dependency marks after a failed append");
  start(default_cfg());
  older = post(seq_submit(7, 1'b0, 1'b1));
  failing = post(seq_submit(7, 1'b1, 1'b1));
  younger_append = post(seq_submit(7, 1'b1, 1'b1));
  other = post(seq_submit(9, 1'b1, 1'b1));
  younger_ended = post(seq_submit(7, 1'b0, 1'b0));
  plan[failing].committed = 1'b0;
  doorbell();
  n_list = '{older, failing, younger_append, other, younger_ended};
  foreach (n_list[i]) begin
    int job;
    wait_dispatched(n_list[i], job);
    check(job >= 0, "marked-test job dispatched");
  end
  wait_ended(younger_ended);
  wait_cycles(10);
  check(job_dep == '0 && records_aw == 0, "no marks and no records before the failure");

  fail_pulses.push_back(plan[failing].job);
  guard = 0;
  while (!append_failed_valid && guard < 100) begin
    @(posedge clk);
    guard++;
  end
  repeat (DEP_MARK_LATENCY) @(posedge clk);
  expect_dep = (NUM_JOBS'(1) << plan[younger_append].job) | (NUM_JOBS'(1) << plan[younger_ended].job);
  check(job_dep == expect_dep, $sformatf(
        "job_dep marks exactly the younger jobs of the sequence (0x%016h, expected 0x%016h)",
        job_dep,
        expect_dep
        ));
  check((job_kill & expect_dep) == expect_dep, "marked jobs are killed");
  check(!job_kill[plan[older].job] && !job_kill[plan[failing].job] && !job_kill[plan[other].job],
        "older jobs and other sequences are not killed");
  plan[younger_append].status = ST_DEPENDENCY;
  plan[younger_append].dep_expected = 1'b1;
  plan[younger_ended].status = ST_DEPENDENCY;
  plan[younger_ended].dep_expected = 1'b1;

  // the marked append still reports committed, and the record must not show it
  foreach (n_list[i]) release_job(n_list[i]);
  pump();
  check(job_dep == '0, "job_dep clears with the table entries");
  check_counters("dependency marks");
endtask

task automatic test_abort_commit_race();
  int n;
  int aborted;
  int kept;
  logic [31:0] data;
  $display("tb_front: abort racing the commit of a waiting record");
  start(default_cfg());
  aborted = 0;
  kept = 0;
  for (int offset = 0; offset < 14; offset++) begin
    n = post(seq_submit(30, 1'b1, 1'b0));
    plan[n].done_late = 1'b1;
    plan[n].done_hold = 1'b1;
    plan[n].either = 1'b1;
    plan[n].other_status = ST_ABORTED;
    doorbell();
    wait_ended(n);
    wait_cycles(5);
    plan[n].done_hold = 1'b0;
    wait_cycles(offset);
    reg_write(A_ABORT, 32'(n));
    wait_acked(records_acked + 1);
    consume();
    reg_read(counter_addr(C_ABORTS), data);
    check((int'(data) > int'(count_aborts)) == (last_status == ST_ABORTED), $sformatf(
          "abort at offset %0d counted exactly when the record shows ABORTED", offset));
    if (int'(data) > int'(count_aborts)) begin
      aborted++;
      count_aborts++;
    end else begin
      kept++;
    end
  end
  check(aborted != 0 && kept != 0, $sformatf(
        "the sweep lands on both sides of the commit (%0d aborted, %0d kept)", aborted, kept));
  check_counters("abort and commit");
endtask

task automatic test_abort_held_append();
  int head;
  int held_append;
  int held_plain;
  int entry;
  int job;
  logic [31:0] word;
  $display("tb_front: aborts of jobs held in descriptor fetch");
  start(default_cfg());
  sched_ready_pct = 0;
  head = post(seq_submit(40, 1'b0, 1'b0));
  held_append = post(seq_submit(40, 1'b1, 1'b0));
  held_plain = post(seq_submit(41, 1'b0, 1'b0));
  doorbell();
  wait_cycles(300);
  check(!plan[head].dispatched, "no job dispatched while the scheduler is not ready");

  // the append goes on to the scheduler, the plain job ends in the job queue
  reg_write(A_ABORT, 32'(held_append));
  reg_write(A_ABORT, 32'(held_plain));
  count_aborts += 2;
  plan[held_append].status = ST_ABORTED;
  plan[held_append].append_report = 1'b0;
  plan[held_append].committed = 1'b0;
  plan[held_append].saturations = '0;
  plan[held_plain].status = ST_ABORTED;
  plan[held_plain].valid = 1'b0;
  wait_cycles(20);
  find_entry(held_append, entry, word);
  check(entry >= 0 && word[23:16] == 8'(ST_ABORTED) && int'(word[26:24]) == STATE_ENDING, $sformatf(
        "held append shows ending and ABORTED (0x%08h)", word));
  sched_ready_pct = 80;
  wait_dispatched(held_append, job);
  check(job == entry, "the aborted append reaches the scheduler");
  pump();
  check(!plan[held_plain].dispatched, "the aborted plain job does not reach the scheduler");
  check_counters("aborts in descriptor fetch");
endtask

task automatic expect_no_record(input int n, input int cycles, input string what);
  int written;
  written = records_aw;
  wait_cycles(cycles);
  consume();
  check(records_aw == written && !plan[n].done, what);
endtask

task automatic test_queue_end_order();
  int older;
  int bad;
  int other;
  int younger;
  int aborted;
  int entry;
  int job;
  submit_t s;
  logic [31:0] word;
  $display("tb_front: records of jobs that end in the job queue");
  start(default_cfg());

  // an invalid descriptor waits for the older job of its sequence
  older = post(seq_submit(50, 1'b0, 1'b1));
  s = seq_submit(50, 1'b0, 1'b0);
  s.d.qtok = 8'h00;
  bad = post(s);
  other = post(seq_submit(51, 1'b0, 1'b0));
  doorbell();
  wait_dispatched(older, job);
  wait_ended(other);
  wait_acked(1);
  expect_no_record(bad, 300, "the invalid descriptor waits for the held job of its sequence");
  check(plan[other].done, "a job of another sequence passes the invalid descriptor");
  find_entry(bad, entry, word);
  check(entry >= 0 && word[23:16] == 8'(ST_DESC_INVALID) && int'(word[26:24]) == STATE_DONE,
        $sformatf("the waiting invalid descriptor shows done (0x%08h)", word));
  release_job(older);
  pump();

  // a job killed at the scheduler waits for the older job of its sequence
  older   = post(seq_submit(54, 1'b0, 1'b1));
  aborted = post(seq_submit(54, 1'b0, 1'b1));
  doorbell();
  wait_dispatched(older, job);
  wait_dispatched(aborted, job);
  reg_write(A_ABORT, 32'(aborted));
  plan[aborted].status = ST_ABORTED;
  count_aborts++;
  wait_ended(aborted);
  expect_no_record(aborted, 300, "the aborted job waits for the held job of its sequence");
  release_job(older);
  pump();

  // a plain job killed in descriptor fetch waits for the older job of its sequence
  sched_ready_pct = 0;
  older = post(seq_submit(55, 1'b0, 1'b1));
  aborted = post(seq_submit(55, 1'b0, 1'b0));
  doorbell();
  wait_cycles(300);
  check(!plan[older].dispatched, "no job dispatched while the scheduler is not ready");
  reg_write(A_ABORT, 32'(aborted));
  plan[aborted].status = ST_ABORTED;
  plan[aborted].valid  = 1'b0;
  count_aborts++;
  wait_cycles(20);
  find_entry(aborted, entry, word);
  check(entry >= 0 && word[23:16] == 8'(ST_ABORTED) && int'(word[26:24]) == STATE_DONE, $sformatf(
        "the job aborted in descriptor fetch ends in the job queue (0x%08h)", word));
  sched_ready_pct = 80;
  wait_dispatched(older, job);
  expect_no_record(aborted, 300, "the job aborted in fetch waits for the held job of its sequence");
  release_job(older);
  pump();
  check(!plan[aborted].dispatched, "the job aborted in fetch does not reach the scheduler");

  // a descriptor whose read failed has no sequence and waits for nothing
  older = post(seq_submit(56, 1'b0, 1'b1));
  doorbell();
  wait_dispatched(older, job);
  younger = post(seq_submit(56, 1'b0, 1'b0));
  hub_err_line[(sw.desc_base>>6)+64'(younger%ring_entries(sw.desc_size))] = 1'b1;
  doorbell();
  wait_acked(records_acked + 1);
  consume();
  check(plan[younger].read_error && plan[younger].done && !plan[older].done,
        "the record of a failed descriptor read passes the held job");
  hub_err_line.delete();
  release_job(older);
  pump();
  check_counters("records of jobs that end in the job queue");
endtask
