module bza_front_chk
  import bza_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     axil_awvalid,
    input logic                     axil_awready,
    input logic [  AXIL_ADDR_W-1:0] axil_awaddr,
    input logic                     axil_wvalid,
    input logic                     axil_wready,
    input logic [  AXIL_DATA_W-1:0] axil_wdata,
    input logic [AXIL_DATA_W/8-1:0] axil_wstrb,
    input logic                     axil_bvalid,
    input logic                     axil_bready,
    input logic [              1:0] axil_bresp,
    input logic                     axil_arvalid,
    input logic                     axil_arready,
    input logic [  AXIL_ADDR_W-1:0] axil_araddr,
    input logic                     axil_rvalid,
    input logic                     axil_rready,
    input logic [  AXIL_DATA_W-1:0] axil_rdata,
    input logic [              1:0] axil_rresp,

    input logic              desc_req_valid,
    input logic              desc_req_ready,
    input logic [ADDR_W-1:0] desc_req_addr,
    input logic [       4:0] desc_req_beats_m1,
    input logic              desc_req_narrow,
    input logic              desc_rsp_valid,
    input logic              desc_rsp_ready,
    input logic              desc_rsp_last,

    input logic                  cpl_awvalid,
    input logic                  cpl_awready,
    input logic [  AXI_ID_W-1:0] cpl_awid,
    input logic [    ADDR_W-1:0] cpl_awaddr,
    input logic [ AXI_LEN_W-1:0] cpl_awlen,
    input logic                  cpl_wvalid,
    input logic                  cpl_wready,
    input logic [AXI_DATA_W-1:0] cpl_wdata,
    input logic [AXI_STRB_W-1:0] cpl_wstrb,
    input logic                  cpl_wlast,
    input logic                  cpl_bvalid,
    input logic                  cpl_bready,
    input logic [  AXI_ID_W-1:0] cpl_bid,
    input logic [           1:0] cpl_bresp,

    input logic job_valid,
    input logic job_ready,
    input job_t job,

    input logic irq,
    input logic [IRQ_W-1:0] irq_status,
    input logic [IRQ_W-1:0] irq_enable
);

  localparam int unsigned OPEN_W = 8;
  localparam int unsigned SLOTS_4K = 64;
  localparam int unsigned BURSTS = 16;
  localparam int unsigned BURST_PTR_W = $clog2(BURSTS);

  // transfers accepted and not yet answered
  logic [OPEN_W-1:0] axil_writes_open;
  logic [OPEN_W-1:0] axil_reads_open;
  logic [OPEN_W-1:0] cpl_writes_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      axil_writes_open <= '0;
      axil_reads_open  <= '0;
      cpl_writes_open  <= '0;
    end else begin
      axil_writes_open <= axil_writes_open + OPEN_W'(axil_awvalid && axil_awready) -
          OPEN_W'(axil_bvalid && axil_bready);
      axil_reads_open <= axil_reads_open + OPEN_W'(axil_arvalid && axil_arready) -
          OPEN_W'(axil_rvalid && axil_rready);
      cpl_writes_open <= cpl_writes_open + OPEN_W'(cpl_awvalid && cpl_awready) -
          OPEN_W'(cpl_bvalid && cpl_bready);
    end
  end

  // beat counts of the descriptor bursts in flight, to frame the responses
  logic [4:0] burst_beats_m1[BURSTS];
  logic [BURST_PTR_W:0] burst_head;
  logic [BURST_PTR_W:0] burst_tail;
  logic [4:0] burst_beat;
  logic burst_end;

  assign burst_end = burst_beat == burst_beats_m1[burst_head[BURST_PTR_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_head <= '0;
      burst_tail <= '0;
      burst_beat <= '0;
    end else begin
      if (desc_req_valid && desc_req_ready) begin
        burst_beats_m1[burst_tail[BURST_PTR_W-1:0]] <= desc_req_beats_m1;
        burst_tail <= burst_tail + 1'b1;
      end
      if (desc_rsp_valid && desc_rsp_ready) begin
        if (burst_end) begin
          burst_head <= burst_head + 1'b1;
          burst_beat <= '0;
        end else begin
          burst_beat <= burst_beat + 1'b1;
        end
      end
    end
  end

  logic axil_aw_stall;
  logic axil_w_stall;
  logic axil_b_stall;
  logic axil_ar_stall;
  logic axil_r_stall;
  logic desc_req_stall;
  logic cpl_aw_stall;
  logic cpl_w_stall;
  logic job_stall;

  assign axil_aw_stall = axil_awvalid && !axil_awready;
  assign axil_w_stall = axil_wvalid && !axil_wready;
  assign axil_b_stall = axil_bvalid && !axil_bready;
  assign axil_ar_stall = axil_arvalid && !axil_arready;
  assign axil_r_stall = axil_rvalid && !axil_rready;
  assign desc_req_stall = desc_req_valid && !desc_req_ready;
  assign cpl_aw_stall = cpl_awvalid && !cpl_awready;
  assign cpl_w_stall = cpl_wvalid && !cpl_wready;
  assign job_stall = job_valid && !job_ready;

  default clocking @(posedge clk);
  endclocking

  // nothing moves while in reset
  a_reset_quiet :
  assert property (!rst_n |-> !(axil_awready || axil_wready || axil_arready || axil_bvalid ||
      axil_rvalid || desc_req_valid || desc_rsp_ready || cpl_awvalid || cpl_wvalid ||
      cpl_bready || job_valid || irq));

  // irq is the registered level of the cycle before, ANDed with rst_n
  // The first edge after time 0 has no cycle before it, so the check starts at the second.
  // The start flag must survive every reset, so it takes its value from its declaration.
  logic irq_raised;
  /* verilator lint_off PROCASSINIT */
  logic irq_started = 1'b0;

  always_ff @(posedge clk) begin
    irq_started <= 1'b1;
  end
  /* verilator lint_on PROCASSINIT */

  assign irq_raised = (irq_status & irq_enable) != '0;

  a_irq_level :
  assert property (irq_started |-> irq == (rst_n && $past(rst_n && irq_raised)))
  else $error("irq is %0d, the level of the cycle before is %0d", irq,
      rst_n && $past(rst_n && irq_raised));

  // register slave
  a_axil_b_hold :
  assert property (disable iff (!rst_n) axil_b_stall |=> axil_bvalid && $stable(axil_bresp));
  a_axil_r_hold :
  assert property (disable iff (!rst_n) axil_r_stall |=> axil_rvalid && $stable(axil_rdata));
  a_axil_b_okay :
  assert property (disable iff (!rst_n) axil_bvalid |-> axil_bresp == 2'b00);
  a_axil_r_okay :
  assert property (disable iff (!rst_n) axil_rvalid |-> axil_rresp == 2'b00);
  a_axil_b_after_write :
  assert property (disable iff (!rst_n) axil_bvalid |-> axil_writes_open != '0);
  a_axil_r_after_read :
  assert property (disable iff (!rst_n) axil_rvalid |-> axil_reads_open != '0);
  a_axil_one_read :
  assert property (disable iff (!rst_n) axil_reads_open <= OPEN_W'(1));

  // register manager, checked so that a faulty driver is caught here
  a_axil_aw_hold :
  assert property (disable iff (!rst_n) axil_aw_stall |=> axil_awvalid && $stable(axil_awaddr));
  a_axil_w_hold :
  assert property (disable iff (!rst_n) axil_w_stall |=> axil_wvalid && $stable(axil_wdata));
  a_axil_wstrb_hold :
  assert property (disable iff (!rst_n) axil_w_stall |=> $stable(axil_wstrb));
  a_axil_ar_hold :
  assert property (disable iff (!rst_n) axil_ar_stall |=> axil_arvalid && $stable(axil_araddr));

  // descriptor reads
  a_desc_req_hold :
  assert property (disable iff (!rst_n) desc_req_stall |=> desc_req_valid);
  a_desc_addr_hold :
  assert property (disable iff (!rst_n) desc_req_stall |=> $stable(desc_req_addr));
  a_desc_beats_hold :
  assert property (disable iff (!rst_n) desc_req_stall |=> $stable(desc_req_beats_m1));
  a_desc_req_shape :
  assert property (disable iff (!rst_n) desc_req_valid |-> desc_req_addr[5:0] == '0 &&
      !desc_req_narrow && desc_req_beats_m1 < 5'd8 &&
      32'(desc_req_addr[11:6]) + 32'(desc_req_beats_m1) < SLOTS_4K);
  a_desc_rsp_expected :
  assert property (disable iff (!rst_n) desc_rsp_valid |-> burst_head != burst_tail &&
      desc_rsp_last == burst_end);
  a_desc_bursts_bound :
  assert property (disable iff (!rst_n) (burst_tail - burst_head) <= (BURST_PTR_W + 1)'(BURSTS));

  // completion writes
  a_cpl_aw_hold :
  assert property (disable iff (!rst_n) cpl_aw_stall |=> cpl_awvalid && $stable(cpl_awaddr));
  a_cpl_w_hold :
  assert property (disable iff (!rst_n) cpl_w_stall |=> cpl_wvalid && $stable(cpl_wdata));
  a_cpl_wstrb_hold :
  assert property (disable iff (!rst_n) cpl_w_stall |=> $stable(cpl_wstrb));
  a_cpl_aw_shape :
  assert property (disable iff (!rst_n) cpl_awvalid |-> cpl_awid == WID_COMPLETION &&
      cpl_awlen == '0 && cpl_awaddr[5:0] == '0);
  a_cpl_w_last :
  assert property (disable iff (!rst_n) cpl_wvalid |-> cpl_wlast);
  a_cpl_b_expected :
  assert property (disable iff (!rst_n) cpl_bvalid |-> cpl_bid == WID_COMPLETION &&
      cpl_writes_open != '0);
  c_cpl_b_error :
  cover property (disable iff (!rst_n) cpl_bvalid && cpl_bresp[1]);
  c_cpl_b_exokay :
  cover property (disable iff (!rst_n) cpl_bvalid && cpl_bresp == 2'b01);

  // jobs to the scheduler
  a_job_hold :
  assert property (disable iff (!rst_n) job_stall |=> job_valid && $stable(job));

endmodule

bind bza_front bza_front_chk u_front_chk (
    .clk(clk),
    .rst_n(rst_n),
    .axil_awvalid(axil.awvalid),
    .axil_awready(axil.awready),
    .axil_awaddr(axil.awaddr),
    .axil_wvalid(axil.wvalid),
    .axil_wready(axil.wready),
    .axil_wdata(axil.wdata),
    .axil_wstrb(axil.wstrb),
    .axil_bvalid(axil.bvalid),
    .axil_bready(axil.bready),
    .axil_bresp(axil.bresp),
    .axil_arvalid(axil.arvalid),
    .axil_arready(axil.arready),
    .axil_araddr(axil.araddr),
    .axil_rvalid(axil.rvalid),
    .axil_rready(axil.rready),
    .axil_rdata(axil.rdata),
    .axil_rresp(axil.rresp),
    .desc_req_valid(desc_rd.req_valid),
    .desc_req_ready(desc_rd.req_ready),
    .desc_req_addr(desc_rd.req_addr),
    .desc_req_beats_m1(desc_rd.req_beats_m1),
    .desc_req_narrow(desc_rd.req_narrow),
    .desc_rsp_valid(desc_rd.rsp_valid),
    .desc_rsp_ready(desc_rd.rsp_ready),
    .desc_rsp_last(desc_rd.rsp_last),
    .cpl_awvalid(cpl_wr.awvalid),
    .cpl_awready(cpl_wr.awready),
    .cpl_awid(cpl_wr.awid),
    .cpl_awaddr(cpl_wr.awaddr),
    .cpl_awlen(cpl_wr.awlen),
    .cpl_wvalid(cpl_wr.wvalid),
    .cpl_wready(cpl_wr.wready),
    .cpl_wdata(cpl_wr.wdata),
    .cpl_wstrb(cpl_wr.wstrb),
    .cpl_wlast(cpl_wr.wlast),
    .cpl_bvalid(cpl_wr.bvalid),
    .cpl_bready(cpl_wr.bready),
    .cpl_bid(cpl_wr.bid),
    .cpl_bresp(cpl_wr.bresp),
    .job_valid(job_out.valid),
    .job_ready(job_out.ready),
    .job(job_out.job),
    .irq(irq),
    .irq_status(irq_status),
    .irq_enable(irq_enable)
);
