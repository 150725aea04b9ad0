module bza_irq
  import bza_pkg::*;
  import bza_front_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic done_valid,
    input logic done_failed,
    input logic done_error,
    input logic doorbell_error,

    input  logic [       IRQ_W-1:0] irq_enable,
    input  logic [       IRQ_W-1:0] irq_clear,
    input  logic [COAL_COUNT_W-1:0] coal_count,
    input  logic [COAL_TIMER_W-1:0] coal_timer,
    output logic [       IRQ_W-1:0] irq_status,
    output logic                    irq
);

  logic [COAL_COUNT_W-1:0] uncounted;
  logic [COAL_TIMER_W-1:0] elapsed;
  logic [COAL_COUNT_W-1:0] threshold;
  logic count_hit;
  logic timer_hit;
  logic coalesce;
  logic [IRQ_W-1:0] raise;

  // a count of 0 behaves as 1
  assign threshold = (coal_count == '0) ? COAL_COUNT_W'(1) : coal_count;
  assign count_hit = done_valid && ({1'b0, uncounted} + 1'b1) >= {1'b0, threshold};
  assign timer_hit = coal_timer != '0 && uncounted != '0 &&
      ({1'b0, elapsed} + 1'b1) >= {1'b0, coal_timer};
  assign coalesce = count_hit || timer_hit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      uncounted <= '0;
      elapsed   <= '0;
    end else if (coalesce) begin
      uncounted <= '0;
      elapsed   <= '0;
    end else begin
      uncounted <= uncounted + COAL_COUNT_W'(done_valid);
      if (uncounted != '0) begin
        elapsed <= elapsed + 1'b1;
      end
    end
  end

  always_comb begin
    raise = '0;
    raise[IRQ_COMPLETION] = coalesce;
    raise[IRQ_JOB_ERROR] = done_valid && done_failed;
    raise[IRQ_RING_ERROR] = (done_valid && done_error) || doorbell_error;
  end

  // a bit raised in the cycle of its clear stays set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | raise;
    end
  end

  // The level leaves a flop, so a raise and a disable at one edge cannot pass a pulse.
  // The AND with rst_n keeps the port low from the start of a reset.
  logic irq_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= (irq_status & irq_enable) != '0;
    end
  end

  assign irq = rst_n && irq_q;

endmodule
