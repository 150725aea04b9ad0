module tb_sched;

  localparam int WATCHDOG_CYCLES = 400000;

  // fixed seeds, one per environment
  localparam logic [63:0] SEED_APPEND_PATH = 64'h0A99_E4D0_5EED_0001;
  localparam logic [63:0] SEED_RESERVE_AT_ISSUE = 64'h0A99_E4D0_5EED_0002;

  logic clk;
  int cycles;

  logic path_done;
  int unsigned path_passed;
  int unsigned path_failed;
  logic tied_done;
  int unsigned tied_passed;
  int unsigned tied_failed;

  // appends reported by the append path
  tb_sched_env #(
      .RESERVE_AT_ISSUE(1'b0),
      .SEED            (SEED_APPEND_PATH)
  ) env_path (
      .clk   (clk),
      .done  (path_done),
      .passed(path_passed),
      .failed(path_failed)
  );

  // appends taken as reserved at the first partition
  tb_sched_env #(
      .RESERVE_AT_ISSUE(1'b1),
      .SEED            (SEED_RESERVE_AT_ISSUE)
  ) env_tied (
      .clk   (clk),
      .done  (tied_done),
      .passed(tied_passed),
      .failed(tied_failed)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= WATCHDOG_CYCLES) begin
      $display("tb_sched: %0d passed, %0d failed", path_passed + tied_passed,
               path_failed + tied_failed + 1);
      $fatal(1, "tb_sched: watchdog expired after %0d cycles", cycles);
    end
  end

  initial begin
    cycles = 0;
    wait (path_done && tied_done);
    $display("tb_sched: %0d passed, %0d failed", path_passed + tied_passed,
             path_failed + tied_failed);
    if (path_failed + tied_failed != 0) $fatal(1, "tb_sched: failures");
    $finish;
  end

endmodule
