module bza_top
  import bza_pkg::*;
#(
    parameter int unsigned ROWS = MAX_ROWS
) (
    input logic clk,
    input logic rst_n,
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    output logic [1:0] s_axil_bresp,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,
    output logic s_axil_rvalid,
    input logic s_axil_rready,
    output logic [AXI_ID_W-1:0] m_axi_rd0_arid,
    output logic [ADDR_W-1:0] m_axi_rd0_araddr,
    output logic [AXI_LEN_W-1:0] m_axi_rd0_arlen,
    output logic [2:0] m_axi_rd0_arsize,
    output logic [1:0] m_axi_rd0_arburst,
    output logic m_axi_rd0_arvalid,
    input logic m_axi_rd0_arready,
    input logic [AXI_ID_W-1:0] m_axi_rd0_rid,
    input logic [AXI_DATA_W-1:0] m_axi_rd0_rdata,
    input logic [1:0] m_axi_rd0_rresp,
    input logic m_axi_rd0_rlast,
    input logic m_axi_rd0_rvalid,
    output logic m_axi_rd0_rready,
    output logic [AXI_ID_W-1:0] m_axi_rd1_arid,
    output logic [ADDR_W-1:0] m_axi_rd1_araddr,
    output logic [AXI_LEN_W-1:0] m_axi_rd1_arlen,
    output logic [2:0] m_axi_rd1_arsize,
    output logic [1:0] m_axi_rd1_arburst,
    output logic m_axi_rd1_arvalid,
    input logic m_axi_rd1_arready,
    input logic [AXI_ID_W-1:0] m_axi_rd1_rid,
    input logic [AXI_DATA_W-1:0] m_axi_rd1_rdata,
    input logic [1:0] m_axi_rd1_rresp,
    input logic m_axi_rd1_rlast,
    input logic m_axi_rd1_rvalid,
    output logic m_axi_rd1_rready,
    output logic [AXI_ID_W-1:0] m_axi_rd2_arid,
    output logic [ADDR_W-1:0] m_axi_rd2_araddr,
    output logic [AXI_LEN_W-1:0] m_axi_rd2_arlen,
    output logic [2:0] m_axi_rd2_arsize,
    output logic [1:0] m_axi_rd2_arburst,
    output logic m_axi_rd2_arvalid,
    input logic m_axi_rd2_arready,
    input logic [AXI_ID_W-1:0] m_axi_rd2_rid,
    input logic [AXI_DATA_W-1:0] m_axi_rd2_rdata,
    input logic [1:0] m_axi_rd2_rresp,
    input logic m_axi_rd2_rlast,
    input logic m_axi_rd2_rvalid,
    output logic m_axi_rd2_rready,
    output logic [AXI_ID_W-1:0] m_axi_rd3_arid,
    output logic [ADDR_W-1:0] m_axi_rd3_araddr,
    output logic [AXI_LEN_W-1:0] m_axi_rd3_arlen,
    output logic [2:0] m_axi_rd3_arsize,
    output logic [1:0] m_axi_rd3_arburst,
    output logic m_axi_rd3_arvalid,
    input logic m_axi_rd3_arready,
    input logic [AXI_ID_W-1:0] m_axi_rd3_rid,
    input logic [AXI_DATA_W-1:0] m_axi_rd3_rdata,
    input logic [1:0] m_axi_rd3_rresp,
    input logic m_axi_rd3_rlast,
    input logic m_axi_rd3_rvalid,
    output logic m_axi_rd3_rready,
    output logic [AXI_ID_W-1:0] m_axi_wr_awid,
    output logic [ADDR_W-1:0] m_axi_wr_awaddr,
    output logic [AXI_LEN_W-1:0] m_axi_wr_awlen,
    output logic [2:0] m_axi_wr_awsize,
    output logic [1:0] m_axi_wr_awburst,
    output logic m_axi_wr_awvalid,
    input logic m_axi_wr_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wr_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wr_wstrb,
    output logic m_axi_wr_wlast,
    output logic m_axi_wr_wvalid,
    input logic m_axi_wr_wready,
    input logic [AXI_ID_W-1:0] m_axi_wr_bid,
    input logic [1:0] m_axi_wr_bresp,
    input logic m_axi_wr_bvalid,
    output logic m_axi_wr_bready,
    output logic irq
);

  // unit interfaces
  bza_axil_if axil ();
  bza_axi_rd_if port[NUM_PORTS] ();
  bza_axi_wr_if axi_wr ();
  bza_axi_wr_if writer[NUM_WRITERS] ();
  bza_rd_if meta[NUM_META_REQ] ();
  bza_comb_rd_if comb_rd[NUM_PORTS] ();
  bza_err_if err[NUM_ERR_SRC] ();
  bza_job_if jobs ();
  bza_jobend_if job_end ();
  bza_part_if part_walk ();
  bza_part_if part_query ();
  bza_part_if part_wb ();
  bza_grant_if grant_walk ();
  bza_retire_if retire_walk ();
  bza_retire_if retire_query ();
  bza_retire_if retire_fetch ();
  bza_retire_if retire_wb ();
  bza_block_if blocks ();
  bza_kv_if kv ();
  bza_query_if #(.ROWS(ROWS)) query ();
  bza_drain_if #(.ROWS(ROWS)) drain ();
  bza_part_if part_append ();
  bza_track_if track[NUM_READ_CHECKS] ();
  bza_track_if track_write ();
  bza_rsv_if rsv ();
  bza_bypass_if bypass ();

  logic [NUM_JOBS-1:0] job_kill;
  logic [NUM_JOBS-1:0] job_dep;
  logic append_start_valid;
  logic [JOB_W-1:0] append_start_job;
  logic append_reserved_valid;
  logic [JOB_W-1:0] append_reserved_job;
  logic append_failed_valid;
  logic [JOB_W-1:0] append_failed_job;
  logic append_done_valid;
  logic [JOB_W-1:0] append_done_job;
  logic append_committed;
  logic [31:0] append_saturations;
  logic seq_clear_valid;
  logic [SEQ_W-1:0] seq_clear_seq;
  logic [NUM_SEQ-1:0] seq_failed;
  logic [NUM_PORTS-1:0] kv_beat;

  // register slave

  assign axil.awaddr = s_axil_awaddr;
  assign axil.awvalid = s_axil_awvalid;
  assign s_axil_awready = axil.awready;
  assign axil.wdata = s_axil_wdata;
  assign axil.wstrb = s_axil_wstrb;
  assign axil.wvalid = s_axil_wvalid;
  assign s_axil_wready = axil.wready;
  assign s_axil_bresp = axil.bresp;
  assign s_axil_bvalid = axil.bvalid;
  assign axil.bready = s_axil_bready;
  assign axil.araddr = s_axil_araddr;
  assign axil.arvalid = s_axil_arvalid;
  assign s_axil_arready = axil.arready;
  assign s_axil_rdata = axil.rdata;
  assign s_axil_rresp = axil.rresp;
  assign s_axil_rvalid = axil.rvalid;
  assign axil.rready = s_axil_rready;

  // read managers
  assign m_axi_rd0_arid = port[0].arid;
  assign m_axi_rd0_araddr = port[0].araddr;
  assign m_axi_rd0_arlen = port[0].arlen;
  assign m_axi_rd0_arsize = port[0].arsize;
  assign m_axi_rd0_arburst = port[0].arburst;
  assign m_axi_rd0_arvalid = port[0].arvalid;
  assign port[0].arready = m_axi_rd0_arready;
  assign port[0].rid = m_axi_rd0_rid;
  assign port[0].rdata = m_axi_rd0_rdata;
  assign port[0].rresp = m_axi_rd0_rresp;
  assign port[0].rlast = m_axi_rd0_rlast;
  assign port[0].rvalid = m_axi_rd0_rvalid;
  assign m_axi_rd0_rready = port[0].rready;

  assign m_axi_rd1_arid = port[1].arid;
  assign m_axi_rd1_araddr = port[1].araddr;
  assign m_axi_rd1_arlen = port[1].arlen;
  assign m_axi_rd1_arsize = port[1].arsize;
  assign m_axi_rd1_arburst = port[1].arburst;
  assign m_axi_rd1_arvalid = port[1].arvalid;
  assign port[1].arready = m_axi_rd1_arready;
  assign port[1].rid = m_axi_rd1_rid;
  assign port[1].rdata = m_axi_rd1_rdata;
  assign port[1].rresp = m_axi_rd1_rresp;
  assign port[1].rlast = m_axi_rd1_rlast;
  assign port[1].rvalid = m_axi_rd1_rvalid;
  assign m_axi_rd1_rready = port[1].rready;

  assign m_axi_rd2_arid = port[2].arid;
  assign m_axi_rd2_araddr = port[2].araddr;
  assign m_axi_rd2_arlen = port[2].arlen;
  assign m_axi_rd2_arsize = port[2].arsize;
  assign m_axi_rd2_arburst = port[2].arburst;
  assign m_axi_rd2_arvalid = port[2].arvalid;
  assign port[2].arready = m_axi_rd2_arready;
  assign port[2].rid = m_axi_rd2_rid;
  assign port[2].rdata = m_axi_rd2_rdata;
  assign port[2].rresp = m_axi_rd2_rresp;
  assign port[2].rlast = m_axi_rd2_rlast;
  assign port[2].rvalid = m_axi_rd2_rvalid;
  assign m_axi_rd2_rready = port[2].rready;

  assign m_axi_rd3_arid = port[3].arid;
  assign m_axi_rd3_araddr = port[3].araddr;
  assign m_axi_rd3_arlen = port[3].arlen;
  assign m_axi_rd3_arsize = port[3].arsize;
  assign m_axi_rd3_arburst = port[3].arburst;
  assign m_axi_rd3_arvalid = port[3].arvalid;
  assign port[3].arready = m_axi_rd3_arready;
  assign port[3].rid = m_axi_rd3_rid;
  assign port[3].rdata = m_axi_rd3_rdata;
  assign port[3].rresp = m_axi_rd3_rresp;
  assign port[3].rlast = m_axi_rd3_rlast;
  assign port[3].rvalid = m_axi_rd3_rvalid;
  assign m_axi_rd3_rready = port[3].rready;

  // write manager
  assign m_axi_wr_awid = axi_wr.awid;
  assign m_axi_wr_awaddr = axi_wr.awaddr;
  assign m_axi_wr_awlen = axi_wr.awlen;
  assign m_axi_wr_awsize = axi_wr.awsize;
  assign m_axi_wr_awburst = axi_wr.awburst;
  assign m_axi_wr_awvalid = axi_wr.awvalid;
  assign axi_wr.awready = m_axi_wr_awready;
  assign m_axi_wr_wdata = axi_wr.wdata;
  assign m_axi_wr_wstrb = axi_wr.wstrb;
  assign m_axi_wr_wlast = axi_wr.wlast;
  assign m_axi_wr_wvalid = axi_wr.wvalid;
  assign axi_wr.wready = m_axi_wr_wready;
  assign axi_wr.bid = m_axi_wr_bid;
  assign axi_wr.bresp = m_axi_wr_bresp;
  assign axi_wr.bvalid = m_axi_wr_bvalid;
  assign m_axi_wr_bready = axi_wr.bready;

  // register file and job queue
  bza_front front (
      .clk(clk),
      .rst_n(rst_n),
      .axil(axil),
      .desc_rd(meta[META_REQ_DESC]),
      .cpl_wr(writer[WRITER_COMPLETION]),
      .job_out(jobs),
      .job_end(job_end),
      .err(err),
      .job_kill(job_kill),
      .job_dep(job_dep),
      .seq_clear_valid(seq_clear_valid),
      .seq_clear_seq(seq_clear_seq),
      .seq_failed(seq_failed),
      .kv_beat(kv_beat),
      .append_start_valid(append_start_valid),
      .append_start_job(append_start_job),
      .append_done_valid(append_done_valid),
      .append_done_job(append_done_job),
      .append_committed(append_committed),
      .append_saturations(append_saturations),
      .append_failed_valid(append_failed_valid),
      .append_failed_job(append_failed_job),
      .irq(irq)
  );

  // scheduler
  bza_sched #(
      .RESERVE_AT_ISSUE(1'b0)
  ) sched (
      .clk(clk),
      .rst_n(rst_n),
      .job_in(jobs),
      .part_walk(part_walk),
      .part_query(part_query),
      .part_wb(part_wb),
      .part_append(part_append),
      .grant_walk(grant_walk),
      .retire_walk(retire_walk),
      .retire_query(retire_query),
      .retire_fetch(retire_fetch),
      .retire_wb(retire_wb),
      .job_end(job_end),
      .job_kill(job_kill),
      .seq_clear_valid(seq_clear_valid),
      .seq_clear_seq(seq_clear_seq),
      .seq_failed(seq_failed),
      .append_reserved_valid(append_reserved_valid),
      .append_reserved_job(append_reserved_job),
      .append_failed_valid(append_failed_valid),
      .append_failed_job(append_failed_job)
  );

  // block-table walker
  bza_walker walker (
      .clk(clk),
      .rst_n(rst_n),
      .part(part_walk),
      .grant(grant_walk),
      .blocks(blocks),
      .table_rd(meta[META_REQ_TABLE]),
      .scale_rd(meta[META_REQ_SCALE]),
      .retire(retire_walk),
      .err(err[ERR_SRC_WALK]),
      .job_kill(job_kill)
  );

  // query loader
  bza_qload #(
      .ROWS(ROWS)
  ) qload (
      .clk(clk),
      .rst_n(rst_n),
      .part(part_query),
      .query_rd(meta[META_REQ_QUERY]),
      .query(query),
      .retire(retire_query),
      .err(err[ERR_SRC_QUERY]),
      .job_kill(job_kill)
  );

  // read ports, KV fetch and reorder
  bza_fetch fetch (
      .clk(clk),
      .rst_n(rst_n),
      .blocks(blocks),
      .meta(meta),
      .comb(comb_rd),
      .port(port),
      .kv(kv),
      .query_commit(query.commit),
      .drain_free(drain.free),
      .retire(retire_fetch),
      .err(err[ERR_SRC_FETCH]),
      .job_kill(job_kill),
      .job_dep(job_dep),
      .kv_beat(kv_beat),
      .track(track),
      .bypass(bypass)
  );

  // score, softmax and PV
  bza_compute #(
      .ROWS(ROWS)
  ) compute (
      .clk(clk),
      .rst_n(rst_n),
      .kv(kv),
      .query(query),
      .drain(drain)
  );

  // normalize and write back
  bza_wb #(
      .ROWS(ROWS)
  ) wb (
      .clk(clk),
      .rst_n(rst_n),
      .part(part_wb),
      .drain(drain),
      .comb_rd(comb_rd),
      .result_wr(writer[WRITER_RESULT]),
      .retire(retire_wb),
      .err(err[ERR_SRC_WB]),
      .job_kill(job_kill)
  );

  // append path and write tracker
  bza_append append (
      .clk(clk),
      .rst_n(rst_n),
      .part(part_append),
      .source_rd(meta[META_REQ_SOURCE]),
      .scale_rd(meta[META_REQ_APPEND_SCALE]),
      .wr(writer[WRITER_APPEND]),
      .rsv(rsv),
      .write_check(track_write),
      .bypass(bypass),
      .err(err[ERR_SRC_APPEND]),
      .job_end(job_end),
      .job_kill(job_kill),
      .job_dep(job_dep),
      .append_start_valid(append_start_valid),
      .append_start_job(append_start_job),
      .append_reserved_valid(append_reserved_valid),
      .append_reserved_job(append_reserved_job),
      .append_failed_valid(append_failed_valid),
      .append_failed_job(append_failed_job),
      .append_done_valid(append_done_valid),
      .append_done_job(append_done_job),
      .append_committed(append_committed),
      .append_saturations(append_saturations)
  );

  bza_tracker tracker (
      .clk(clk),
      .rst_n(rst_n),
      .rsv(rsv),
      .read_check(track),
      .write_check(track_write)
  );

  // write arbiter
  bza_wr_arb #(
      .N(NUM_WRITERS)
  ) wr_arb (
      .clk(clk),
      .rst_n(rst_n),
      .writer(writer),
      .axi(axi_wr)
  );

endmodule
