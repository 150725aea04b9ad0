module bza_wb_chk
  import bza_pkg::*;
  import bza_wb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic aw_valid,
    input logic aw_ready,
    input logic [ADDR_W-1:0] aw_addr,
    input logic [AXI_LEN_W-1:0] aw_len,
    input logic w_valid,
    input logic w_ready,
    input logic [AXI_DATA_W-1:0] w_data,
    input logic [AXI_STRB_W-1:0] w_strb,
    input logic w_last,
    input logic b_valid,
    input logic b_ready,
    input logic [AXI_ID_W-1:0] b_id,
    input logic err_valid,
    input logic err_ready,
    input logic [JOB_W-1:0] err_job,
    input logic [ADDR_W-1:0] err_addr,
    input logic part_ready,
    input logic drain_valid,
    input logic drain_free,
    input logic [JOB_W-1:0] drain_job,
    input logic retire_valid,
    input logic drain_start,
    input logic [JOB_W-1:0] drain_entry_job,
    input logic [SLOT_W:0] occupancy,
    input logic ack_valid,
    input logic [PENDING_W-1:0] ack_pending,
    input logic [BURST_LEN_W-1:0] ack_len,
    input logic drop_valid,
    input logic [PENDING_W-1:0] drop_pending,
    input logic [BURST_LEN_W-1:0] drop_len,
    input logic conv_start,
    input logic conv_busy,
    input logic comb_start,
    input logic comb_start_stopped,
    input logic comb_retire,
    input logic header_last_partial,
    input logic [JOB_W-1:0] header_job,
    input logic [JOB_W-1:0] set_job
);

  // nothing is offered or accepted in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !aw_valid && !w_valid && !b_ready && !err_valid && !part_ready && !drain_free && !retire_valid)
  else $error("wb handshake active in reset");

  // handshakes hold until accepted
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid && !aw_ready |=>
                   aw_valid && $stable(
      aw_addr
  ) && $stable(
      aw_len
  ))
  else $error("wb write address changed before awready");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && !w_ready |=> w_valid && $stable(
      w_data
  ) && $stable(
      w_strb
  ) && $stable(
      w_last
  ))
  else $error("wb write data changed before wready");

  a_err_stable :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid && !err_ready |=>
                   err_valid && $stable(
      err_job
  ) && $stable(
      err_addr
  ))
  else $error("wb error report changed before ready");

  a_bid :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> b_id == WID_RESULT)
  else $error("wb write response with a foreign ID");

  // drain and partition order
  a_free_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) drain_free |-> drain_valid)
  else $error("wb freed a drain set that was not valid");

  a_drain_job :
  assert property (@(posedge clk) disable iff (!rst_n) drain_start |-> drain_job == drain_entry_job)
  else $error("wb drain set of another job than the partition in order");

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= (SLOT_W + 1)'(SLOTS))
  else $error("wb partition queue overflow");

  a_conv_idle :
  assert property (@(posedge clk) disable iff (!rst_n) conv_start |-> !conv_busy)
  else $error("wb drain read started while busy");

  // an entry whose job is stopped is never started
  a_comb_start_live :
  assert property (@(posedge clk) disable iff (!rst_n) comb_start |-> !comb_start_stopped)
  else $error("wb combine started for a stopped job");

  // a combine retirement never overtakes an error report of the unit
  logic comb_retire_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      comb_retire_q <= 1'b0;
    end else begin
      comb_retire_q <= comb_retire;
    end
  end

  a_comb_retire_after_error :
  assert property (@(posedge clk) disable iff (!rst_n) comb_retire_q |-> !err_valid)
  else $error("wb combine retirement sent beside an error report");

  // M* is taken from the maxima of the job whose last partial is written
  a_set_owner :
  assert property (@(posedge clk) disable iff (!rst_n) header_last_partial |-> set_job == header_job)
  else $error("wb M* written from the maxima of another job");

  // pending beats never go negative
  a_ack_pending :
  assert property (@(posedge clk) disable iff (!rst_n) ack_valid |->
                   ack_pending >= PENDING_W'(ack_len))
  else $error("wb write response for a slot without pending beats");

  a_drop_pending :
  assert property (@(posedge clk) disable iff (!rst_n) drop_valid |->
                   drop_pending >= PENDING_W'(drop_len))
  else $error("wb dropped burst for a slot without pending beats");

endmodule

bind bza_wb bza_wb_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .aw_valid(result_wr.awvalid),
    .aw_ready(result_wr.awready),
    .aw_addr(result_wr.awaddr),
    .aw_len(result_wr.awlen),
    .w_valid(result_wr.wvalid),
    .w_ready(result_wr.wready),
    .w_data(result_wr.wdata),
    .w_strb(result_wr.wstrb),
    .w_last(result_wr.wlast),
    .b_valid(result_wr.bvalid),
    .b_ready(result_wr.bready),
    .b_id(result_wr.bid),
    .err_valid(err.valid),
    .err_ready(err.ready),
    .err_job(err.job),
    .err_addr(err.addr),
    .part_ready(part.ready),
    .drain_valid(drain.valid),
    .drain_free(drain.free),
    .drain_job(drain.tok.job),
    .retire_valid(retire.valid),
    .drain_start(drain_start),
    .drain_entry_job(entries[drain_slot].job),
    .occupancy(occupancy),
    .ack_valid(ack_valid && ack_owner < OWNER_W'(SLOTS)),
    .ack_pending(slot_pending[SLOT_W'(ack_owner)]),
    .ack_len(ack_len),
    .drop_valid(drop_valid && drop_owner < OWNER_W'(SLOTS)),
    .drop_pending(slot_pending[SLOT_W'(drop_owner)]),
    .drop_len(drop_len),
    .conv_start(drain_start),
    .conv_busy(conv_busy),
    .comb_start(comb_start),
    .comb_start_stopped(comb.stop[comb.start_entry]),
    .comb_retire(comb_retire),
    .header_last_partial(conv_valid && conv_scratch && conv_last_partial && conv_meta.quarter == '0),
    .header_job(entries[SLOT_W'(conv_meta.owner)].job),
    .set_job(set_job)
);
