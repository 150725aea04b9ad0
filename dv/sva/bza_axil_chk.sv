module bza_axil_chk
  import bza_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [AXIL_ADDR_W-1:0] awaddr,
    input logic awvalid,
    input logic awready,
    input logic [AXIL_DATA_W-1:0] wdata,
    input logic [AXIL_DATA_W/8-1:0] wstrb,
    input logic wvalid,
    input logic wready,
    input logic [1:0] bresp,
    input logic bvalid,
    input logic bready,
    input logic [AXIL_ADDR_W-1:0] araddr,
    input logic arvalid,
    input logic arready,
    input logic [AXIL_DATA_W-1:0] rdata,
    input logic [1:0] rresp,
    input logic rvalid,
    input logic rready,
    input logic irq
);

  // outputs are reset by the first edge of a synchronous reset, so checking
  // starts one cycle into it
  logic reset_q;
  always_ff @(posedge clk) reset_q <= !rst_n;

  // write address and data
  a_aw_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid);
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> $stable(awaddr));
  a_w_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid);
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> $stable(
      {wdata, wstrb}
  ));

  // write response
  a_b_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid);
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> $stable(bresp));
  a_b_okay :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> bresp == 2'b00);

  // read address and data
  a_ar_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid);
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> $stable(araddr));
  a_r_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid);
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> $stable(
      {rdata, rresp}
  ));
  a_r_okay :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> rresp == 2'b00);

  // reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_q |->
    !awready && !wready && !arready && !bvalid && !rvalid && !irq);
  a_reset_manager_quiet :
  assert property (@(posedge clk) !rst_n |-> !awvalid && !wvalid && !arvalid);

endmodule
