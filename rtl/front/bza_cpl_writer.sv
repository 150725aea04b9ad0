module bza_cpl_writer
  import bza_pkg::*;
  import bza_front_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [     ADDR_W-1:0] cpl_base,
    input  logic [RING_SIZE_W-1:0] cpl_size,
    input  logic [ DESC_IDX_W-1:0] cpl_cons,
    output logic [ DESC_IDX_W-1:0] cpl_prod,
    input  logic                   ring_reset,

    input  logic                    record_ready,
    input  logic        [JOB_W-1:0] record_job,
    input  cpl_record_t             record,
    output logic                    record_take,

    bza_axi_wr_if.manager cpl_wr,

    output logic                done_valid,
    output logic    [JOB_W-1:0] done_job,
    output status_e             done_status,
    output logic                done_error
);

  localparam int unsigned INFLIGHT_W = $clog2(CPL_INFLIGHT);

  // records selected and not yet acknowledged
  logic [JOB_W-1:0] inflight_job[CPL_INFLIGHT];
  status_e inflight_status[CPL_INFLIGHT];
  logic [INFLIGHT_W:0] inflight_head;
  logic [INFLIGHT_W:0] inflight_tail;
  logic [INFLIGHT_W:0] inflight_count;
  logic b_fire;

  assign inflight_count = inflight_tail - inflight_head;
  assign b_fire = cpl_wr.bvalid & cpl_wr.bready;

  // the write index runs ahead of CPL_PROD by the records in flight
  logic [DESC_IDX_W-1:0] write_index;
  logic [DESC_IDX_W-1:0] ring_mask;
  logic [DESC_IDX_W-1:0] write_slot;
  logic [DESC_IDX_W:0] ring_entries;
  logic [DESC_IDX_W-1:0] ring_used;
  logic room;
  logic aw_pending;
  logic w_pending;

  assign ring_mask = DESC_IDX_W'((1 << cpl_size) - 1);
  assign write_slot = write_index & ring_mask;
  assign ring_entries = (DESC_IDX_W + 1)'(1) << cpl_size;
  assign ring_used = write_index - cpl_cons;
  assign room = {1'b0, ring_used} < ring_entries;

  // the record is committed in this cycle
  assign record_take = record_ready && room && !aw_pending && !w_pending &&
      inflight_count < (INFLIGHT_W + 1)'(CPL_INFLIGHT);

  cpl_record_t record_q;
  logic [CPL_LANE_W-1:0] lane_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_pending <= 1'b0;
      w_pending <= 1'b0;
      inflight_head <= '0;
      inflight_tail <= '0;
      cpl_prod <= '0;
      write_index <= '0;
    end else begin
      if (record_take) begin
        aw_pending <= 1'b1;
      end else if (cpl_wr.awready) begin
        aw_pending <= 1'b0;
      end

      if (record_take) begin
        w_pending <= 1'b1;
      end else if (cpl_wr.wready) begin
        w_pending <= 1'b0;
      end

      if (record_take) begin
        inflight_tail <= inflight_tail + 1'b1;
      end
      if (b_fire) begin
        inflight_head <= inflight_head + 1'b1;
      end

      if (ring_reset) begin
        cpl_prod <= '0;
      end else if (b_fire) begin
        cpl_prod <= cpl_prod + 1'b1;
      end

      if (ring_reset) begin
        write_index <= '0;
      end else if (record_take) begin
        write_index <= write_index + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (record_take) begin
      inflight_job[inflight_tail[INFLIGHT_W-1:0]] <= record_job;
      inflight_status[inflight_tail[INFLIGHT_W-1:0]] <= record.status;
      cpl_wr.awaddr <= (cpl_base + ADDR_W'({write_slot, CPL_SHIFT'(0)})) & ~ADDR_W'(BEAT_BYTES - 1);
      lane_q <= write_slot[CPL_LANE_W-1:0];
      record_q <= record;
      record_q.phase <= !write_index[cpl_size];
    end
  end

  assign cpl_wr.awid = WID_COMPLETION;
  assign cpl_wr.awlen = '0;
  assign cpl_wr.awsize = AXI_SIZE_64B;
  assign cpl_wr.awburst = AXI_BURST_INCR;
  assign cpl_wr.awvalid = rst_n & aw_pending;
  assign cpl_wr.wdata = {CPL_LANES{record_q}};
  assign cpl_wr.wstrb = AXI_STRB_W'({CPL_BYTES{1'b1}}) << (CPL_BYTES * lane_q);
  assign cpl_wr.wlast = 1'b1;
  assign cpl_wr.wvalid = rst_n & w_pending;
  assign cpl_wr.bready = rst_n;

  assign done_valid = b_fire;
  assign done_job = inflight_job[inflight_head[INFLIGHT_W-1:0]];
  assign done_status = inflight_status[inflight_head[INFLIGHT_W-1:0]];
  assign done_error = cpl_wr.bresp[1];

endmodule
