module bza_rdport_chk
  import bza_pkg::*;
  import bza_fetch_pkg::*;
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
    input logic rlast,
    input logic rvalid,
    input logic rready
);

  localparam int unsigned IDS = 1 << AXI_ID_W;

  logic [AXI_ID_W+ADDR_W+AXI_LEN_W+4:0] request;
  logic [AXI_ID_W+ADDR_W+AXI_LEN_W+4:0] request_q;
  logic ar_wait_q;
  logic ar_fire;
  logic r_fire;
  logic [IDS-1:0] open_q;
  logic [AXI_LEN_W:0] left_q[IDS];
  int unsigned total_q;
  int unsigned meta_q;
  logic [BOUNDARY_SHIFT:0] span_end;

  assign request = {arid, araddr, arlen, arsize, arburst};
  assign ar_fire = arvalid && arready;
  assign r_fire = rvalid && rready;
  assign span_end = {1'b0, araddr[BOUNDARY_SHIFT-1:0]}
      + ((BOUNDARY_SHIFT + 1)'(arlen) + 1'b1) * ((BOUNDARY_SHIFT + 1)'(1) << arsize);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_wait_q <= 1'b0;
    end else begin
      ar_wait_q <= arvalid && !arready;
    end
  end

  always_ff @(posedge clk) begin
    request_q <= request;
  end

  // burst bookkeeping seen at the pins
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q  <= '0;
      total_q <= 0;
      meta_q  <= 0;
    end else begin
      total_q <= total_q + 32'(ar_fire) - 32'(r_fire && rlast);
      meta_q <= meta_q + 32'(ar_fire && arid >= AXI_ID_W'(META_ID_BASE))
          - 32'(r_fire && rlast && rid >= AXI_ID_W'(META_ID_BASE));
      for (int i = 0; i < IDS; i++) begin
        if (ar_fire && arid == AXI_ID_W'(i)) begin
          open_q[i] <= 1'b1;
          left_q[i] <= {1'b0, arlen} + 1'b1;
        end else if (r_fire && rid == AXI_ID_W'(i)) begin
          left_q[i] <= left_q[i] - 1'b1;
          if (rlast) begin
            open_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  // nothing asserted in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !arvalid && !rready)
  else $error("arvalid or rready asserted in reset");

  // address channel
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_wait_q |-> arvalid && request == request_q)
  else $error("AR changed before arready");

  a_ar_incr :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> arburst == BURST_INCR)
  else $error("AR burst is not INCR");

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |->
      (arsize == SIZE_BEAT && araddr[BEAT_SHIFT-1:0] == '0 && arlen < AXI_LEN_W'(MAX_BURST_BEATS))
      || (arsize == SIZE_NARROW && arlen == '0 && araddr[2:0] == '0
          && arid >= AXI_ID_W'(META_ID_BASE)))
  else $error("AR size, length or alignment out of range");

  a_ar_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> span_end <= (BOUNDARY_SHIFT + 1)'(1 << BOUNDARY_SHIFT))
  else $error("AR crosses a 4 KB boundary");

  a_ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !open_q[arid])
  else $error("AR reuses an outstanding ID");

  // outstanding limits
  a_total_limit :
  assert property (@(posedge clk) disable iff (!rst_n) total_q <= PORT_OUTSTANDING)
  else $error("more than %0d bursts outstanding", PORT_OUTSTANDING);

  a_meta_limit :
  assert property (@(posedge clk) disable iff (!rst_n) meta_q <= META_MAX_OUTSTANDING)
  else $error("more than %0d metadata bursts outstanding", META_MAX_OUTSTANDING);

  // read data channel
  a_r_open :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> open_q[rid])
  else $error("R beat for an ID with no burst");

  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_fire |-> rlast == (left_q[rid] == (AXI_LEN_W + 1)'(1)))
  else $error("rlast does not match arlen");

  // every read has its space before it leaves
  a_r_ready :
  assert property (@(posedge clk) disable iff (!rst_n) total_q != 0 |-> rready)
  else $error("rready low with a burst outstanding");

endmodule

bind bza_rdport bza_rdport_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .arid(axi.arid),
    .araddr(axi.araddr),
    .arlen(axi.arlen),
    .arsize(axi.arsize),
    .arburst(axi.arburst),
    .arvalid(axi.arvalid),
    .arready(axi.arready),
    .rid(axi.rid),
    .rlast(axi.rlast),
    .rvalid(axi.rvalid),
    .rready(axi.rready)
);
