module bza_ram_1r1w #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 512,
    localparam int unsigned ADDR_WIDTH = $clog2(DEPTH)
) (
    input logic clk,
    input logic wr_en,
    input logic [ADDR_WIDTH-1:0] wr_addr,
    input logic [WIDTH-1:0] wr_data,
    input logic rd_en,
    input logic [ADDR_WIDTH-1:0] rd_addr,
    output logic [WIDTH-1:0] rd_data
);

  // behavioural model, which synthesis replaces with ASAP7 fakeregfile macros
  // (128 x 64 tiles, one read and one write port) for arrays over 4096 bits
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

  // a read of the row written in the same cycle returns the old contents
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data <= mem[rd_addr];
    end
  end

endmodule
