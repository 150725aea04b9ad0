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

  // ASAP7 fakeregfile tile, one read and one write port
  localparam int unsigned TILE_DEPTH = 128;
  localparam int unsigned TILE_WIDTH = 64;
  localparam int unsigned TILE_ADDR_WIDTH = $clog2(TILE_DEPTH);
  localparam int unsigned MACRO_MIN_BITS = 4096;

  localparam int unsigned TILE_ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned TILE_COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned PADDED_WIDTH = TILE_COLUMNS * TILE_WIDTH;
  localparam int unsigned PADDED_ADDR_WIDTH = TILE_ADDR_WIDTH + $clog2(TILE_ROWS);

  // arrays over 4096 bits become macros in synthesis only, so every simulation
  // runs the behavioural array below
`ifdef SYNTHESIS
  localparam bit MACRO_TARGET = 1'b1;
`else
  localparam bit MACRO_TARGET = 1'b0;
`endif
  localparam bit USE_MACRO = MACRO_TARGET && DEPTH * WIDTH > MACRO_MIN_BITS;

  if (USE_MACRO) begin : g_macro
    logic [PADDED_ADDR_WIDTH-1:0] wr_addr_padded;
    logic [PADDED_ADDR_WIDTH-1:0] rd_addr_padded;
    logic [PADDED_WIDTH-1:0] wr_data_padded;
    logic [PADDED_WIDTH-1:0] tile_rd_data[TILE_ROWS];
    logic [PADDED_WIDTH-1:0] rd_data_padded;

    assign wr_addr_padded = PADDED_ADDR_WIDTH'(wr_addr);
    assign rd_addr_padded = PADDED_ADDR_WIDTH'(rd_addr);
    assign wr_data_padded = PADDED_WIDTH'(wr_data);

    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
      logic row_wr_en;
      logic row_rd_en;

      if (TILE_ROWS == 1) begin : g_single
        assign row_wr_en = wr_en;
        assign row_rd_en = rd_en;
      end else begin : g_banked
        assign row_wr_en = wr_en && wr_addr_padded[PADDED_ADDR_WIDTH-1:TILE_ADDR_WIDTH] == row;
        assign row_rd_en = rd_en && rd_addr_padded[PADDED_ADDR_WIDTH-1:TILE_ADDR_WIDTH] == row;
      end

      for (genvar column = 0; column < TILE_COLUMNS; column++) begin : g_column
        fakeregfile_128x64 u_tile (
            .wclk(clk),
            .wen_in(row_wr_en),
            .waddr_in(wr_addr_padded[TILE_ADDR_WIDTH-1:0]),
            .wdata_in(wr_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in({TILE_WIDTH{1'b1}}),
            .rclk(clk),
            .ren_in(row_rd_en),
            .raddr_in(rd_addr_padded[TILE_ADDR_WIDTH-1:0]),
            .rdata_out(tile_rd_data[row][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    // row select follows the read, so rd_data holds between reads as in the array
    if (TILE_ROWS == 1) begin : g_one_row
      assign rd_data_padded = tile_rd_data[0];
    end else begin : g_row_select
      logic [PADDED_ADDR_WIDTH-TILE_ADDR_WIDTH-1:0] rd_row;

      always_ff @(posedge clk) begin
        if (rd_en) begin
          rd_row <= rd_addr_padded[PADDED_ADDR_WIDTH-1:TILE_ADDR_WIDTH];
        end
      end

      assign rd_data_padded = tile_rd_data[rd_row];
    end

    assign rd_data = rd_data_padded[WIDTH-1:0];
  end else begin : g_array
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
  end

endmodule
