module bza_axi_wr_chk
  import bza_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [AXI_ID_W-1:0] awid,
    input logic [ADDR_W-1:0] awaddr,
    input logic [AXI_LEN_W-1:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic awvalid,
    input logic awready,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic [AXI_STRB_W-1:0] wstrb,
    input logic wlast,
    input logic wvalid,
    input logic wready,
    input logic [AXI_ID_W-1:0] bid,
    input logic [1:0] bresp,
    input logic bvalid,
    input logic bready
);

  // outputs are reset by the first edge of a synchronous reset, so checking
  // starts one cycle into it
  logic reset_q;
  always_ff @(posedge clk) reset_q <= !rst_n;

  // address channel
  a_aw_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid);
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ));

  // data channel
  a_w_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid);
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> $stable(
      {wdata, wstrb, wlast}
  ));

  // response channel
  a_b_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid);
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> $stable({bid, bresp}));

  // reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_q |-> !awvalid && !wvalid && !bready && !bvalid);

endmodule
