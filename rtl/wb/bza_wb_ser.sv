module bza_wb_ser
  import bza_pkg::*;
  import bza_wb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [OWNER_W-1:0] in_owner,
    input logic [QUARTER_W-1:0] in_quarter,
    input logic [BEAT_ADDR_W-1:0] in_base,
    input fp64_t in_max,
    input fp64_t in_sum,
    input fp64_t in_job_max,
    input fp64_t in_acc[LANES_PER_BEAT],
    output logic in_take,
    input logic push_space,
    output logic push_valid,
    output logic [AXI_DATA_W-1:0] push_data,
    output logic [BEAT_ADDR_W-1:0] push_addr,
    output logic [OWNER_W-1:0] push_owner,
    output logic push_last
);

  localparam int unsigned BEAT_W = 3;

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
      push_data[2*FP64_W+:FP64_W] = in_job_max;
    end else begin
      for (int word = 0; word < WORDS_PER_BEAT; word++) begin
        push_data[word*FP64_W+:FP64_W] = in_acc[(32'(current)-1)*WORDS_PER_BEAT+word];
      end
    end
  end

  // beat k of the row's record
  assign push_addr  = in_base + BEAT_ADDR_W'({in_quarter, 2'b00}) + BEAT_ADDR_W'(current);
  assign push_owner = in_owner;

endmodule
