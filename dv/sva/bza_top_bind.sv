bind bza_top bza_axil_chk u_axil_chk (
    .clk(clk),
    .rst_n(rst_n),
    .awaddr(s_axil_awaddr),
    .awvalid(s_axil_awvalid),
    .awready(s_axil_awready),
    .wdata(s_axil_wdata),
    .wstrb(s_axil_wstrb),
    .wvalid(s_axil_wvalid),
    .wready(s_axil_wready),
    .bresp(s_axil_bresp),
    .bvalid(s_axil_bvalid),
    .bready(s_axil_bready),
    .araddr(s_axil_araddr),
    .arvalid(s_axil_arvalid),
    .arready(s_axil_arready),
    .rdata(s_axil_rdata),
    .rresp(s_axil_rresp),
    .rvalid(s_axil_rvalid),
    .rready(s_axil_rready),
    .irq(irq)
);

bind bza_top bza_axi_wr_chk u_wr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .awid(m_axi_wr_awid),
    .awaddr(m_axi_wr_awaddr),
    .awlen(m_axi_wr_awlen),
    .awsize(m_axi_wr_awsize),
    .awburst(m_axi_wr_awburst),
    .awvalid(m_axi_wr_awvalid),
    .awready(m_axi_wr_awready),
    .wdata(m_axi_wr_wdata),
    .wstrb(m_axi_wr_wstrb),
    .wlast(m_axi_wr_wlast),
    .wvalid(m_axi_wr_wvalid),
    .wready(m_axi_wr_wready),
    .bid(m_axi_wr_bid),
    .bresp(m_axi_wr_bresp),
    .bvalid(m_axi_wr_bvalid),
    .bready(m_axi_wr_bready)
);

bind bza_top bza_axi_rd_chk u_rd0_chk (
    .clk(clk),
    .rst_n(rst_n),
    .arid(m_axi_rd0_arid),
    .araddr(m_axi_rd0_araddr),
    .arlen(m_axi_rd0_arlen),
    .arsize(m_axi_rd0_arsize),
    .arburst(m_axi_rd0_arburst),
    .arvalid(m_axi_rd0_arvalid),
    .arready(m_axi_rd0_arready),
    .rid(m_axi_rd0_rid),
    .rdata(m_axi_rd0_rdata),
    .rresp(m_axi_rd0_rresp),
    .rlast(m_axi_rd0_rlast),
    .rvalid(m_axi_rd0_rvalid),
    .rready(m_axi_rd0_rready)
);

bind bza_top bza_axi_rd_chk u_rd1_chk (
    .clk(clk),
    .rst_n(rst_n),
    .arid(m_axi_rd1_arid),
    .araddr(m_axi_rd1_araddr),
    .arlen(m_axi_rd1_arlen),
    .arsize(m_axi_rd1_arsize),
    .arburst(m_axi_rd1_arburst),
    .arvalid(m_axi_rd1_arvalid),
    .arready(m_axi_rd1_arready),
    .rid(m_axi_rd1_rid),
    .rdata(m_axi_rd1_rdata),
    .rresp(m_axi_rd1_rresp),
    .rlast(m_axi_rd1_rlast),
    .rvalid(m_axi_rd1_rvalid),
    .rready(m_axi_rd1_rready)
);

bind bza_top bza_axi_rd_chk u_rd2_chk (
    .clk(clk),
    .rst_n(rst_n),
    .arid(m_axi_rd2_arid),
    .araddr(m_axi_rd2_araddr),
    .arlen(m_axi_rd2_arlen),
    .arsize(m_axi_rd2_arsize),
    .arburst(m_axi_rd2_arburst),
    .arvalid(m_axi_rd2_arvalid),
    .arready(m_axi_rd2_arready),
    .rid(m_axi_rd2_rid),
    .rdata(m_axi_rd2_rdata),
    .rresp(m_axi_rd2_rresp),
    .rlast(m_axi_rd2_rlast),
    .rvalid(m_axi_rd2_rvalid),
    .rready(m_axi_rd2_rready)
);

bind bza_top bza_axi_rd_chk u_rd3_chk (
    .clk(clk),
    .rst_n(rst_n),
    .arid(m_axi_rd3_arid),
    .araddr(m_axi_rd3_araddr),
    .arlen(m_axi_rd3_arlen),
    .arsize(m_axi_rd3_arsize),
    .arburst(m_axi_rd3_arburst),
    .arvalid(m_axi_rd3_arvalid),
    .arready(m_axi_rd3_arready),
    .rid(m_axi_rd3_rid),
    .rdata(m_axi_rd3_rdata),
    .rresp(m_axi_rd3_rresp),
    .rlast(m_axi_rd3_rlast),
    .rvalid(m_axi_rd3_rvalid),
    .rready(m_axi_rd3_rready)
);
