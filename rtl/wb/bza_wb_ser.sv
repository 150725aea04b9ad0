module bza_wb_ser
  import bza_pkg::*;
  import bza_wb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [SLOT_W-1:0] in_slot,
    input logic [ROW_W-1:0] in_row,
    input logic [QUARTER_W-1:0] in_quarter,
    input logic [BEAT_ADDR_W-1:0] in_base,
    input fp64_t in_max,
    input fp64_t in_sum,
    input fp64_t in_acc[LANES_PER_BEAT],
    output logic in_take,
    input logic push_space,
    output logic push_valid,
    output logic [AXI_DATA_W-1:0] push_data,
    output logic [BEAT_ADDR_W-1:0] push_addr,
    output logic [SLOT_W-1:0] push_slot,
    output logic push_last
);

  localparam int unsigned BEAT_W = 3;
  localparam int unsigned OFFSET_BEATS_W = 10;

  // beat 0 is the row header, written with quarter 0 only
  logic started;
  logic [BEAT_W-1:0] beat;
  logic [BEAT_W-1:0] current;

  assign current = started ? beat : (in_quarter == '0 ? 3'd0 : 3'd1);
  assign push_valid = in_valid && push_space;
  assign push_last = current == 3'd4;
  assign in_take = push_valid && push_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b0;
      beat <= '0;
    end else if (push_valid) begin
      started <= !push_last;
      beat <= current + 1'b1;
    end
  end

  // beat data
  always_comb begin
    push_data = '0;
    if (current == '0) begin
      push_data[0+:FP64_W] = in_max;
      push_data[FP64_W+:FP64_W] = in_sum;
    end else begin
      for (int word = 0; word < WORDS_PER_BEAT; word++) begin
        push_data[word*FP64_W+:FP64_W] = in_acc[(32'(current)-1)*WORDS_PER_BEAT+word];
      end
    end
  end

  // scratch_ptr + 34816 p + 1088 r + 64 k, with the partition base precomputed
  logic [OFFSET_BEATS_W-1:0] offset;

  assign offset = OFFSET_BEATS_W'(in_row) * OFFSET_BEATS_W'(SCRATCH_ROW_BEATS) +
      OFFSET_BEATS_W'({in_quarter, 2'b00}) + OFFSET_BEATS_W'(current);
  assign push_addr = in_base + BEAT_ADDR_W'(offset);
  assign push_slot = in_slot;

endmodule
