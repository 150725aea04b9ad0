module bza_wb_wrq
  import bza_pkg::*;
  import bza_wb_pkg::*;
#(
    parameter  int unsigned DEPTH   = WRQ_DEPTH,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    output logic space,
    input logic push_valid,
    input logic [AXI_DATA_W-1:0] push_data,
    input logic [BEAT_ADDR_W-1:0] push_addr,
    input logic [OWNER_W-1:0] push_owner,
    input logic push_last,
    output logic burst_valid,
    output burst_t burst,
    input logic burst_pop,
    output logic [AXI_DATA_W-1:0] data_head,
    input logic data_pop
);

  // open burst
  logic open;
  logic [BEAT_ADDR_W-1:0] open_addr;
  logic [BURST_LEN_W-1:0] open_len;
  logic close;
  burst_t closed;

  // a burst ends with its segment or at a 4 KB boundary
  assign close = push_last || push_addr[5:0] == '1;
  assign closed = '{
          addr: open ? open_addr : push_addr,
          len: open ? open_len + 1'b1 : BURST_LEN_W'(1),
          owner: push_owner
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= 1'b0;
    end else if (push_valid) begin
      open <= !close;
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid && !close) begin
      open_addr <= closed.addr;
      open_len  <= closed.len;
    end
  end

  // beat data
  logic [AXI_DATA_W-1:0] data[DEPTH];
  logic [PTR_W-1:0] data_wr;
  logic [PTR_W-1:0] data_rd;
  logic [COUNT_W-1:0] data_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_wr <= '0;
      data_rd <= '0;
      data_count <= '0;
    end else begin
      if (push_valid) begin
        data_wr <= data_wr + 1'b1;
      end
      if (data_pop) begin
        data_rd <= data_rd + 1'b1;
      end
      data_count <= data_count + COUNT_W'(push_valid) - COUNT_W'(data_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid) begin
      data[data_wr] <= push_data;
    end
  end

  assign data_head = data[data_rd];
  assign space = data_count < COUNT_W'(DEPTH);

  // A burst is offered only once all its beats are queued, so its data never waits
  // on the producer after the address is granted.
  burst_t bursts[DEPTH];
  logic [PTR_W-1:0] burst_wr;
  logic [PTR_W-1:0] burst_rd;
  logic [COUNT_W-1:0] burst_count;
  logic burst_push;

  assign burst_push = push_valid && close;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_wr <= '0;
      burst_rd <= '0;
      burst_count <= '0;
    end else begin
      if (burst_push) begin
        burst_wr <= burst_wr + 1'b1;
      end
      if (burst_pop) begin
        burst_rd <= burst_rd + 1'b1;
      end
      burst_count <= burst_count + COUNT_W'(burst_push) - COUNT_W'(burst_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (burst_push) begin
      bursts[burst_wr] <= closed;
    end
  end

  assign burst_valid = burst_count != '0;
  assign burst = bursts[burst_rd];

endmodule
