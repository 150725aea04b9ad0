module bza_sched_count
  import bza_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  start,
    input  logic [     LEN_W-1:0] len,
    input  logic [     LEN_W-1:0] part_len,
    output logic                  done,
    output logic [PART_CNT_W-1:0] count
);

  localparam int unsigned STEP_W = $clog2(PART_CNT_W + 1);
  localparam int unsigned BLOCK_SHIFT = $clog2(PAGE_TOKENS);

  logic [LEN_W-1:0] len_blocks;
  logic [LEN_W-1:0] part_blocks;
  logic [PART_CNT_W-1:0] numerator;

  logic [PART_CNT_W-1:0] quotient;
  logic [PART_CNT_W-1:0] remainder;
  logic [PART_CNT_W-1:0] divisor;
  logic [STEP_W-1:0] steps;

  logic [PART_CNT_W:0] trial;
  logic [PART_CNT_W:0] difference;
  logic take;

  // ceil(len / part_len) = ceil(ceil(len / 16) / (part_len / 16)), both below 2^14
  assign len_blocks = (len + LEN_W'(PAGE_TOKENS - 1)) >> BLOCK_SHIFT;
  assign part_blocks = part_len >> BLOCK_SHIFT;
  assign numerator = PART_CNT_W'(len_blocks + part_blocks - LEN_W'(1));

  // restoring division, one quotient bit per cycle
  assign trial = {remainder, quotient[PART_CNT_W-1]};
  assign difference = trial - {1'b0, divisor};
  assign take = !difference[PART_CNT_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      steps <= '0;
      done  <= 1'b0;
    end else if (start) begin
      steps <= STEP_W'(PART_CNT_W);
      done  <= 1'b0;
    end else if (steps != '0) begin
      steps <= steps - STEP_W'(1);
      done  <= steps == STEP_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      quotient  <= numerator;
      remainder <= '0;
      divisor   <= part_blocks[PART_CNT_W-1:0];
    end else if (steps != '0) begin
      quotient  <= {quotient[PART_CNT_W-2:0], take};
      remainder <= take ? difference[PART_CNT_W-1:0] : trial[PART_CNT_W-1:0];
    end
  end

  assign count = quotient;

endmodule
