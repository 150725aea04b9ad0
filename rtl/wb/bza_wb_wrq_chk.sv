module bza_wb_wrq_chk
  import bza_wb_pkg::*;
#(
    parameter  int unsigned DEPTH   = WRQ_DEPTH,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    input logic space,
    input logic burst_pop,
    input logic burst_valid,
    input logic data_pop,
    input logic [COUNT_W-1:0] data_count,
    input logic [COUNT_W-1:0] burst_count
);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> space)
  else $error("write queue push while full");

  a_burst_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) burst_pop |-> burst_valid)
  else $error("write queue burst pop while empty");

  a_data_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) data_pop |-> data_count != '0)
  else $error("write queue data pop while empty");

  // every finished burst still has all its beats queued
  a_bursts_covered :
  assert property (@(posedge clk) disable iff (!rst_n) burst_count <= data_count)
  else $error("write queue burst without its data");

endmodule

bind bza_wb_wrq bza_wb_wrq_chk #(
    .DEPTH(DEPTH)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push_valid(push_valid),
    .space(space),
    .burst_pop(burst_pop),
    .burst_valid(burst_valid),
    .data_pop(data_pop),
    .data_count(data_count),
    .burst_count(burst_count)
);
