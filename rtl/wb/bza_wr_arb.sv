module bza_wr_arb
  import bza_pkg::*;
#(
    parameter int unsigned N = NUM_WRITERS,
    localparam int unsigned WRITER_W = N > 1 ? $clog2(N) : 1
) (
    input logic clk,
    input logic rst_n,
    bza_axi_wr_if.subordinate writer[N],
    bza_axi_wr_if.manager axi
);

  localparam int unsigned ORDER_DEPTH = 8;
  localparam int unsigned ORDER_PTR_W = $clog2(ORDER_DEPTH);

  // writer signals as arrays
  logic [N-1:0] aw_valid;
  logic [AXI_ID_W-1:0] aw_id[N];
  logic [ADDR_W-1:0] aw_addr[N];
  logic [AXI_LEN_W-1:0] aw_len[N];
  logic [2:0] aw_size[N];
  logic [1:0] aw_burst[N];
  logic [N-1:0] w_valid;
  logic [AXI_DATA_W-1:0] w_data[N];
  logic [AXI_STRB_W-1:0] w_strb[N];
  logic [N-1:0] w_last;
  logic [N-1:0] b_ready;
  logic [N-1:0] aw_grant;
  logic [N-1:0] w_ready;
  logic [N-1:0] b_match;

  for (genvar index = 0; index < N; index++) begin : g_writer
    assign aw_valid[index] = writer[index].awvalid;
    assign aw_id[index] = writer[index].awid;
    assign aw_addr[index] = writer[index].awaddr;
    assign aw_len[index] = writer[index].awlen;
    assign aw_size[index] = writer[index].awsize;
    assign aw_burst[index] = writer[index].awburst;
    assign w_valid[index] = writer[index].wvalid;
    assign w_data[index] = writer[index].wdata;
    assign w_strb[index] = writer[index].wstrb;
    assign w_last[index] = writer[index].wlast;
    assign b_ready[index] = writer[index].bready;

    assign writer[index].awready = rst_n && aw_grant[index];
    assign writer[index].wready = rst_n && w_ready[index];
    assign writer[index].bvalid = rst_n && axi.bvalid && b_match[index];
    assign writer[index].bid = axi.bid;
    assign writer[index].bresp = axi.bresp;
  end

  // address grant, round robin over whole bursts
  logic [ORDER_PTR_W:0] order_count;
  logic [WRITER_W-1:0] last_grant;
  logic [WRITER_W-1:0] grant_index;
  logic aw_out_valid;
  logic aw_free;
  logic grant_any;

  assign aw_free = !aw_out_valid || axi.awready;

  always_comb begin
    aw_grant = '0;
    grant_index = '0;
    if (rst_n && aw_free && order_count < (ORDER_PTR_W + 1)'(ORDER_DEPTH)) begin
      for (int step = 1; step <= N; step++) begin
        automatic logic [WRITER_W:0] index = (WRITER_W + 1)'(last_grant) + (WRITER_W + 1)'(step);
        if (index >= (WRITER_W + 1)'(N)) begin
          index = index - (WRITER_W + 1)'(N);
        end
        if (aw_valid[index[WRITER_W-1:0]] && aw_grant == '0) begin
          aw_grant[index[WRITER_W-1:0]] = 1'b1;
          grant_index = index[WRITER_W-1:0];
        end
      end
    end
  end

  assign grant_any = aw_grant != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_out_valid <= 1'b0;
      last_grant   <= '0;
    end else if (grant_any) begin
      aw_out_valid <= 1'b1;
      last_grant   <= grant_index;
    end else if (axi.awready) begin
      aw_out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_any) begin
      axi.awid <= aw_id[grant_index];
      axi.awaddr <= aw_addr[grant_index];
      axi.awlen <= aw_len[grant_index];
      axi.awsize <= aw_size[grant_index];
      axi.awburst <= aw_burst[grant_index];
    end
  end

  assign axi.awvalid = rst_n && aw_out_valid;

  // Each writer keeps one AWID. It is learned from the writer's first burst, and every
  // response with that ID returns to the same writer.
  logic [N-1:0] id_known;
  logic [AXI_ID_W-1:0] id_of[N];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_known <= '0;
    end else begin
      id_known <= id_known | aw_grant;
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < N; index++) begin
      if (aw_grant[index]) begin
        id_of[index] <= aw_id[index];
      end
    end
  end

  always_comb begin
    for (int index = 0; index < N; index++) begin
      b_match[index] = id_known[index] && id_of[index] == axi.bid;
    end
  end

  assign axi.bready = rst_n && (b_match & b_ready) != '0;

  // data beats in address order
  logic [WRITER_W-1:0] order_q[ORDER_DEPTH];
  logic [ORDER_PTR_W-1:0] order_wr;
  logic [ORDER_PTR_W-1:0] order_rd;
  logic [WRITER_W-1:0] w_owner;
  logic w_active;
  logic w_done;

  // data waits for its own address handshake, so no subordinate sees W before AW
  logic [ORDER_PTR_W:0] address_ahead;

  assign w_owner  = order_q[order_rd];
  assign w_active = rst_n && order_count != '0 && address_ahead != '0;
  assign w_done   = axi.wvalid && axi.wready && axi.wlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      address_ahead <= '0;
    end else begin
      address_ahead <= address_ahead + (ORDER_PTR_W + 1)'(axi.awvalid && axi.awready) -
          (ORDER_PTR_W + 1)'(w_done);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_wr <= '0;
      order_rd <= '0;
      order_count <= '0;
    end else begin
      if (grant_any) begin
        order_wr <= order_wr + 1'b1;
      end
      if (w_done) begin
        order_rd <= order_rd + 1'b1;
      end
      order_count <= order_count + (ORDER_PTR_W + 1)'(grant_any) - (ORDER_PTR_W + 1)'(w_done);
    end
  end

  always_ff @(posedge clk) begin
    if (grant_any) begin
      order_q[order_wr] <= grant_index;
    end
  end

  always_comb begin
    w_ready = '0;
    w_ready[w_owner] = w_active && axi.wready;
  end

  assign axi.wvalid = w_active && w_valid[w_owner];
  assign axi.wdata  = w_data[w_owner];
  assign axi.wstrb  = w_strb[w_owner];
  assign axi.wlast  = w_last[w_owner];

endmodule
