module bza_axi_rd_chk
  import bza_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [AXI_ID_W-1:0] arid,
    input logic [ADDR_W-1:0] araddr,
    input logic [AXI_LEN_W-1:0] arlen,
    input logic [2:0] arsize,
    input logic [1:0] arburst,
    input logic arvalid,
    input logic arready,
    input logic [AXI_ID_W-1:0] rid,
    input logic [AXI_DATA_W-1:0] rdata,
    input logic [1:0] rresp,
    input logic rlast,
    input logic rvalid,
    input logic rready
);

  // outputs are reset by the first edge of a synchronous reset, so checking
  // starts one cycle into it
  logic reset_q;
  always_ff @(posedge clk) reset_q <= !rst_n;

  // address channel
  a_ar_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid);
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> $stable(
      {arid, araddr, arlen, arsize, arburst}
  ));

  // data channel
  a_r_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid);
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> $stable(
      {rid, rdata, rresp, rlast}
  ));

  // reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_q |-> !arvalid && !rready && !rvalid);

endmodule
