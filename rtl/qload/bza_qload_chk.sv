module bza_qload_chk
  import bza_pkg::*;
#(
    parameter int unsigned PTR_W = 3,
    parameter int unsigned CNT_W = 8,
    parameter int unsigned BURST_BEATS = 32
) (
    input logic clk,
    input logic rst_n,

    input logic req_valid,
    input logic req_ready,
    input logic [ADDR_W-1:0] req_addr,
    input logic [4:0] req_beats_m1,
    input logic rsp_valid,
    input logic rsp_ready,
    input logic err_valid,
    input logic err_ready,
    input status_e err_status,
    input logic [ADDR_W-1:0] err_addr,
    input logic [JOB_W-1:0] err_job,
    input logic wr_valid,
    input logic commit,
    input logic shadow_free,

    input logic [PTR_W-1:0] wr_dist,
    input logic [PTR_W-1:0] rq_dist,
    input logic [PTR_W-1:0] rs_dist,
    input logic [PTR_W-1:0] cp_dist,
    input logic copy_read,
    input logic beat_take,
    input logic copy_set,
    input logic [CNT_W-1:0] copy_count,
    input logic response_set,
    input logic [CNT_W-1:0] response_count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // handshakes hold until taken
  assert property (req_valid && !req_ready |=> req_valid && $stable(
      req_addr
  ) && $stable(
      req_beats_m1
  ));
  assert property (err_valid && !err_ready |=> err_valid && $stable(
      err_status
  ) && $stable(
      err_addr
  ) && $stable(
      err_job
  ));

  // The hub counts this reader with the job queue, but it leaves an offered beat for one
  // cycle only, as a staging set closes. A report held on the error port stops it longer,
  // which the job queue never does, because it takes every report as it comes.
  a_rsp_wait :
  assert property (rsp_valid && !rsp_ready |=> !rsp_valid || rsp_ready || (err_valid && !err_ready));

  // bursts of at most BURST_BEATS aligned beats inside one 4 KB page
  assert property (req_valid |-> 32'(req_beats_m1) < BURST_BEATS && req_addr[5:0] == '0 &&
                   (7'(req_addr[11:6]) + 7'(req_beats_m1)) < 7'd64);

  // shadow writes only while the shadow set is free, and never with the commit
  assert property (wr_valid |-> shadow_free);
  assert property (commit |-> !wr_valid);

  // pointer order: retire, response, request, intake, and copy behind request
  assert property (wr_dist <= PTR_W'(FETCH_SLOTS));
  assert property (rq_dist <= wr_dist);
  assert property (rs_dist <= rq_dist);
  assert property (cp_dist <= rq_dist);
  assert property (rq_dist <= PTR_W'(2));

  // a copy behind arriving responses reads only beats already written
  assert property (copy_read && cp_dist == rs_dist |-> copy_count < response_count);
  assert property (copy_read && beat_take
                   |-> {copy_set, copy_count} != {response_set, response_count});
  assert property (copy_read |-> cp_dist <= rs_dist);

endmodule

bind bza_qload bza_qload_chk #(
    .PTR_W(PTR_W),
    .CNT_W(BEAT_CNT_W),
    .BURST_BEATS(Q_BURST_BEATS)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .req_valid     (query_rd.req_valid),
    .req_ready     (query_rd.req_ready),
    .req_addr      (query_rd.req_addr),
    .req_beats_m1  (query_rd.req_beats_m1),
    .rsp_valid     (query_rd.rsp_valid),
    .rsp_ready     (query_rd.rsp_ready),
    .err_valid     (err.valid),
    .err_ready     (err.ready),
    .err_status    (err.status),
    .err_addr      (err.addr),
    .err_job       (err.job),
    .wr_valid      (query.wr_valid),
    .commit        (query.commit),
    .shadow_free   (query.shadow_free),
    .wr_dist       (wr_dist),
    .rq_dist       (rq_dist),
    .rs_dist       (rs_dist),
    .cp_dist       (cp_dist),
    .copy_read     (copy_read),
    .beat_take     (beat_take),
    .copy_set      (cp_ptr[0]),
    .copy_count    (copy_count),
    .response_set  (rs_ptr[0]),
    .response_count(rs_count)
);
