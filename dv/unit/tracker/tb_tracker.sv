// testbench processes share counters and start from declared values
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
module tb_tracker;
  import bza_pkg::*;

  localparam int unsigned ENTRIES = TRACK_ENTRIES;
  localparam int unsigned READ_CHECKS = NUM_READ_CHECKS;
  localparam int unsigned SEED_TRACKER = 32'h5452_4B31;
  localparam int unsigned PHASE_CYCLES = 20000;
  localparam int unsigned STALL_LIMIT = 2000;
  localparam int unsigned WATCHDOG = 400000;
  localparam logic [ADDR_W-1:0] HIGH_BASE = 64'hFFFF_F000_0000_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned stall = 0;

  always #5 clk = !clk;

  bza_rsv_if rsv ();
  bza_track_if read_check[READ_CHECKS] ();
  bza_track_if write_check ();

  // read check ports, driven from arrays
  logic check_valid[READ_CHECKS];
  logic [JOB_W-1:0] check_job[READ_CHECKS];
  logic [ADDR_W-1:0] check_first[READ_CHECKS];
  logic [ADDR_W-1:0] check_last[READ_CHECKS];
  logic check_hold[READ_CHECKS];

  for (genvar port = 0; port < READ_CHECKS; port++) begin : g_read
    assign read_check[port].valid = check_valid[port];
    assign read_check[port].job = check_job[port];
    assign read_check[port].first = check_first[port];
    assign read_check[port].last = check_last[port];
    assign check_hold[port] = read_check[port].hold;
  end

  bza_tracker #(
      .ENTRIES(ENTRIES),
      .READ_CHECKS(READ_CHECKS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .rsv(rsv),
      .read_check(read_check),
      .write_check(write_check)
  );

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_tracker: cycle %0d: %s", cycle, what);
    end
  endfunction

  // reference table, aged by a reservation count
  bit model_occupied[ENTRIES];
  logic [JOB_W-1:0] model_job[ENTRIES];
  logic [ADDR_W-1:0] model_first[ENTRIES];
  logic [ADDR_W-1:0] model_last[ENTRIES];
  longint unsigned model_order[ENTRIES];
  longint unsigned reservations = 0;

  function automatic int model_count();
    int count = 0;
    for (int i = 0; i < ENTRIES; i++) begin
      count += int'(model_occupied[i]);
    end
    return count;
  endfunction

  function automatic bit overlaps(input logic [ADDR_W-1:0] first, input logic [ADDR_W-1:0] last,
                                  input logic [ADDR_W-1:0] entry_first,
                                  input logic [ADDR_W-1:0] entry_last);
    return first <= entry_last && entry_first <= last;
  endfunction

  function automatic bit expect_read(input logic [JOB_W-1:0] job, input logic [ADDR_W-1:0] first,
                                     input logic [ADDR_W-1:0] last);
    for (int i = 0; i < ENTRIES; i++) begin
      if (model_occupied[i] && model_job[i] != job && overlaps(
              first, last, model_first[i], model_last[i]
          )) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit expect_write(input logic [JOB_W-1:0] job, input logic [ADDR_W-1:0] first,
                                      input logic [ADDR_W-1:0] last);
    longint unsigned newest_own = 0;
    bit has_own = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (model_occupied[i] && model_job[i] == job) begin
        has_own = 1'b1;
        if (model_order[i] > newest_own) begin
          newest_own = model_order[i];
        end
      end
    end
    if (!has_own) begin
      return 1'b0;
    end
    for (int i = 0; i < ENTRIES; i++) begin
      if (model_occupied[i] && model_job[i] != job && model_order[i] < newest_own && overlaps(
              first, last, model_first[i], model_last[i]
          )) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // stimulus settings of the current phase
  int unsigned reserve_rate = 60;
  int unsigned free_rate = 30;
  int unsigned release_rate = 3;
  int unsigned check_rate = 70;
  int unsigned job_span = 4;
  bit high_addresses = 1'b0;
  bit hold_full = 1'b0;

  // events that the run must reach
  int unsigned seen_full = 0;
  int unsigned seen_full_stall = 0;
  int unsigned seen_free_reserve = 0;
  int unsigned seen_release_reserve = 0;
  int unsigned seen_all_three = 0;
  int unsigned seen_release_check = 0;
  int unsigned seen_read_hold = 0;
  int unsigned seen_write_hold = 0;
  int unsigned seen_write_pass = 0;
  int unsigned seen_adjacent = 0;
  int unsigned seen_first_cycle = 0;
  bit after_reset = 1'b0;
  bit releasing = 1'b0;

  function automatic logic [JOB_W-1:0] draw_job();
    return JOB_W'($urandom_range(job_span - 1));
  endfunction

  function automatic int occupied_entry();
    int count = model_count();
    int pick;
    if (count == 0) begin
      return -1;
    end
    pick = $urandom_range(count - 1);
    for (int i = 0; i < ENTRIES; i++) begin
      if (model_occupied[i]) begin
        if (pick == 0) begin
          return i;
        end
        pick--;
      end
    end
    return -1;
  endfunction

  // lines, pages and scale pairs near each other, so ranges meet often
  task automatic draw_range(output logic [ADDR_W-1:0] first, output logic [ADDR_W-1:0] last);
    int unsigned size;
    int unsigned start;
    case ($urandom_range(
        3
    ))
      0: size = 8;
      1: size = 64;
      2: size = 64 * (1 + $urandom_range(3));
      default: size = PAGE_BYTES;
    endcase
    start = $urandom_range(8 * PAGE_BYTES / 8) * 8;
    first = (high_addresses ? HIGH_BASE : '0) + ADDR_W'(start);
    last  = first + ADDR_W'(size - 1);
  endtask

  // a check range placed against an occupied entry
  task automatic draw_check(output logic [ADDR_W-1:0] first, output logic [ADDR_W-1:0] last);
    int entry = occupied_entry();
    if (entry < 0 || chance(25)) begin
      draw_range(first, last);
      return;
    end
    case ($urandom_range(
        5
    ))
      0: begin
        first = model_first[entry];
        last  = model_last[entry];
      end
      1: begin
        last  = model_first[entry] - 1;
        first = last - ADDR_W'($urandom_range(127));
      end
      2: begin
        first = model_last[entry] + 1;
        last  = first + ADDR_W'($urandom_range(127));
      end
      3: begin
        first = model_last[entry];
        last  = first + ADDR_W'($urandom_range(127));
      end
      4: begin
        last  = model_first[entry];
        first = last - ADDR_W'($urandom_range(127));
      end
      default: begin
        first = model_first[entry] + ADDR_W'($urandom_range(7));
        last  = first;
      end
    endcase
    if (first > last) begin
      first = last;
    end
  endtask

  // checks of the current cycle against the model
  task automatic compare();
    bit expect_hold;
    check(rsv.ready == (model_count() < ENTRIES), "ready differs from the vacant entries");
    if (rsv.valid && rsv.ready) begin
      check(32'(rsv.entry) < ENTRIES && !model_occupied[rsv.entry],
            "reservation given an occupied entry");
    end
    for (int port = 0; port < READ_CHECKS; port++) begin
      expect_hold = check_valid[port] &&
          expect_read(check_job[port], check_first[port], check_last[port]);
      check(check_hold[port] == expect_hold, $sformatf("read check %0d hold", port));
      seen_read_hold += int'(expect_hold);
    end
    expect_hold = write_check.valid &&
        expect_write(write_check.job, write_check.first, write_check.last);
    check(write_check.hold == expect_hold, "write check hold");
    seen_write_hold += int'(expect_hold);
    if (write_check.valid && !expect_hold && expect_read(
            write_check.job, write_check.first, write_check.last
        )) begin
      seen_write_pass++;
    end
  endtask

  // coverage of same-cycle events, taken before the model moves on
  task automatic note_events();
    bit reserve = rsv.valid && rsv.ready;
    bit releasing_now = rsv.release_valid;
    seen_full += int'(model_count() == ENTRIES);
    seen_full_stall += int'(model_count() == ENTRIES && rsv.valid && rsv.free_valid);
    seen_free_reserve += int'(reserve && rsv.free_valid);
    seen_release_reserve += int'(reserve && releasing_now);
    seen_all_three += int'(reserve && releasing_now && rsv.free_valid);
    if (after_reset) begin
      seen_first_cycle += int'(reserve);
    end
    if (releasing_now) begin
      for (int port = 0; port < READ_CHECKS; port++) begin
        for (int i = 0; i < ENTRIES; i++) begin
          if (check_valid[port] && check_hold[port] && model_occupied[i]
              && model_job[i] == rsv.release_job && model_job[i] != check_job[port]
              && overlaps(
                  check_first[port], check_last[port], model_first[i], model_last[i]
              )) begin
            seen_release_check++;
          end
        end
      end
    end
    for (int port = 0; port < READ_CHECKS; port++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (check_valid[port] && model_occupied[i]
            && (check_last[port] + 1 == model_first[i]
            || check_first[port] == model_last[i] + 1)) begin
          seen_adjacent++;
        end
      end
    end
  endtask

  // handshakes of the current cycle, seen by the checks of the next
  task automatic update_model();
    bit reserve = rsv.valid && rsv.ready;
    if (rsv.free_valid) begin
      model_occupied[rsv.free_entry] = 1'b0;
    end
    if (rsv.release_valid) begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (model_job[i] == rsv.release_job) begin
          model_occupied[i] = 1'b0;
        end
      end
    end
    if (reserve) begin
      model_occupied[rsv.entry] = 1'b1;
      model_job[rsv.entry] = rsv.job;
      model_first[rsv.entry] = rsv.first;
      model_last[rsv.entry] = rsv.last;
      reservations++;
      model_order[rsv.entry] = reservations;
    end
    stall = rsv.valid && !rsv.ready ? stall + 1 : 0;
  endtask

  task automatic clear_model();
    for (int i = 0; i < ENTRIES; i++) begin
      model_occupied[i] = 1'b0;
    end
  endtask

  task automatic drive_idle();
    rsv.valid <= 1'b0;
    rsv.free_valid <= 1'b0;
    rsv.release_valid <= 1'b0;
    for (int port = 0; port < READ_CHECKS; port++) begin
      check_valid[port] <= 1'b0;
    end
    write_check.valid <= 1'b0;
  endtask

  // stimulus of the next cycle, drawn against the model after this edge
  task automatic drive_next(input bit keep_request);
    logic [ADDR_W-1:0] first;
    logic [ADDR_W-1:0] last;
    int entry;

    if (!keep_request) begin
      rsv.valid <= chance(reserve_rate);
      rsv.job   <= draw_job();
      draw_range(first, last);
      rsv.first <= first;
      rsv.last  <= last;
    end

    entry = occupied_entry();
    rsv.free_valid <= entry >= 0 && !(hold_full && model_count() == ENTRIES && chance(
        80
    )) && chance(
        free_rate
    );
    rsv.free_entry <= TRACK_W'(entry < 0 ? 0 : entry);

    entry = occupied_entry();
    rsv.release_valid <= chance(release_rate);
    rsv.release_job   <= entry >= 0 && chance(80) ? model_job[entry] : draw_job();

    for (int port = 0; port < READ_CHECKS; port++) begin
      draw_check(first, last);
      check_valid[port] <= chance(check_rate);
      check_job[port]   <= draw_job();
      check_first[port] <= first;
      check_last[port]  <= last;
    end
    draw_check(first, last);
    write_check.valid <= chance(check_rate);
    write_check.job   <= draw_job();
    write_check.first <= first;
    write_check.last  <= last;
  endtask

  always @(posedge clk) begin
    bit keep_request;
    cycle++;
    if (!rst_n) begin
      check(!rsv.ready, "ready in reset");
      clear_model();
      drive_idle();
      if (releasing) begin
        rsv.valid <= 1'b1;
        rsv.job   <= draw_job();
        rsv.first <= ADDR_W'(64);
        rsv.last  <= ADDR_W'(127);
      end
      after_reset <= releasing;
    end else begin
      compare();
      note_events();
      keep_request = rsv.valid && !rsv.ready;
      update_model();
      check(stall < STALL_LIMIT, "reservation waited too long");
      drive_next(keep_request);
      after_reset <= 1'b0;
    end
  end

  task automatic run_phase(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // a reservation is offered in the first cycle after reset
  task automatic reset_for(input int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    releasing <= 1'b1;
    @(posedge clk);
    releasing <= 1'b0;
    rst_n <= 1'b1;
  endtask

  initial begin
    void'($urandom(SEED_TRACKER));
    repeat (4) @(posedge clk);
    reset_for(1);

    // few jobs, many overlaps
    run_phase(PHASE_CYCLES);

    // table kept full, frees rare
    reserve_rate = 95;
    free_rate = 10;
    release_rate = 1;
    hold_full = 1'b1;
    run_phase(PHASE_CYCLES);

    // reset in mid-traffic
    reset_for(3);

    // every job, high addresses, frequent releases
    reserve_rate = 70;
    free_rate = 25;
    release_rate = 10;
    hold_full = 1'b0;
    job_span = NUM_JOBS;
    high_addresses = 1'b1;
    run_phase(PHASE_CYCLES);

    // two jobs, busy table, same-cycle free, release and reservation
    reserve_rate = 90;
    free_rate = 50;
    release_rate = 20;
    job_span = 2;
    high_addresses = 1'b0;
    run_phase(PHASE_CYCLES);

    reserve_rate = 0;
    free_rate = 0;
    release_rate = 0;
    check_rate = 0;
    repeat (2) @(posedge clk);
    check(seen_full > 100, "table full");
    check(seen_full_stall > 10, "reservation waiting on a full table while an entry is freed");
    check(seen_free_reserve > 100, "free and reservation in one cycle");
    check(seen_release_reserve > 100, "release and reservation in one cycle");
    check(seen_all_three > 10, "free, release and reservation in one cycle");
    check(seen_release_check > 10, "read held by an entry released in the same cycle");
    check(seen_read_hold > 1000, "read holds");
    check(seen_write_hold > 100, "write holds");
    check(seen_write_pass > 100, "writes past younger entries of other jobs");
    check(seen_adjacent > 100, "adjacent ranges");
    check(seen_first_cycle == 2, "reservation in the first cycle after reset");
    $display("tb_tracker: %0d cycles, %0d reservations", cycle, reservations);
    $display("tb_tracker: full %0d, free+reserve %0d, release+reserve %0d, all three %0d",
             seen_full, seen_free_reserve, seen_release_reserve, seen_all_three);
    $display("tb_tracker: release+check %0d, read holds %0d, write holds %0d, write passes %0d",
             seen_release_check, seen_read_hold, seen_write_hold, seen_write_pass);
    $display("tb_tracker: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_tracker: failures");
    end
    $finish;
  end

  initial begin
    #(64'(WATCHDOG) * 10 + 1000);
    $fatal(1, "tb_tracker: watchdog expired");
  end

endmodule
