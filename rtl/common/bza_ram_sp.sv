module bza_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned ADDR_WIDTH = $clog2(DEPTH)
) (
    input logic clk,
    input logic en,
    input logic wr_en,
    input logic [ADDR_WIDTH-1:0] addr,
    input logic [WIDTH-1:0] wr_data,
    output logic [WIDTH-1:0] rd_data
);

  // behavioural model, which synthesis replaces with ASAP7 fakeram macros (one port,
  // no write mask) for arrays over 4096 bits
  logic [WIDTH-1:0] mem[DEPTH];

  // a write cycle leaves rd_data unchanged
  always_ff @(posedge clk) begin
    if (en) begin
      if (wr_en) begin
        mem[addr] <= wr_data;
      end else begin
        rd_data <= mem[addr];
      end
    end
  end

endmodule
