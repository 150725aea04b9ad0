// flat ports around the query loader, so eqy can take it as a top
module bza_qload_flat
  import bza_pkg::*;
#(
    parameter int unsigned ROWS = 8
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        part_valid,
    output logic                        part_ready,
    input  part_t                       part_data,
    output logic                        req_valid,
    input  logic                        req_ready,
    output logic        [ ADDR_W-1:0]   req_addr,
    output logic        [        4:0]   req_beats_m1,
    output logic                        req_narrow,
    output logic        [  JOB_W-1:0]   req_job,
    output logic                        req_check,
    input  logic                        rsp_valid,
    output logic                        rsp_ready,
    input  logic        [AXI_DATA_W-1:0] rsp_data,
    input  logic                        rsp_last,
    input  logic                        rsp_err,
    output logic                        wr_valid,
    output logic [$clog2(ROWS)-1:0]     wr_row,
    output logic        [QUARTER_W-1:0] wr_quarter,
    output logic        [AXI_DATA_W-1:0] wr_data,
    output logic                        commit,
    output factor_t                     factor,
    input  logic                        shadow_free,
    output logic                        retire_valid,
    output logic        [  JOB_W-1:0]   retire_job,
    output logic                        err_valid,
    input  logic                        err_ready,
    output logic        [  JOB_W-1:0]   err_job,
    output status_e                     err_status,
    output logic        [ ADDR_W-1:0]   err_addr,
    input  logic        [NUM_JOBS-1:0]  job_kill
);

  bza_part_if part ();
  bza_rd_if query_rd ();
  bza_query_if #(.ROWS(ROWS)) query ();
  bza_retire_if retire ();
  bza_err_if err ();

  assign part.valid = part_valid;
  assign part_ready = part.ready;
  assign part.part = part_data;
  assign req_valid = query_rd.req_valid;
  assign query_rd.req_ready = req_ready;
  assign req_addr = query_rd.req_addr;
  assign req_beats_m1 = query_rd.req_beats_m1;
  assign req_narrow = query_rd.req_narrow;
  assign req_job = query_rd.req_job;
  assign req_check = query_rd.req_check;
  assign query_rd.rsp_valid = rsp_valid;
  assign rsp_ready = query_rd.rsp_ready;
  assign query_rd.rsp_data = rsp_data;
  assign query_rd.rsp_last = rsp_last;
  assign query_rd.rsp_err = rsp_err;
  assign wr_valid = query.wr_valid;
  assign wr_row = query.wr_row;
  assign wr_quarter = query.wr_quarter;
  assign wr_data = query.wr_data;
  assign commit = query.commit;
  assign factor = query.factor;
  assign query.shadow_free = shadow_free;
  assign retire_valid = retire.valid;
  assign retire_job = retire.job;
  assign err_valid = err.valid;
  assign err.ready = err_ready;
  assign err_job = err.job;
  assign err_status = err.status;
  assign err_addr = err.addr;

  bza_qload #(
      .ROWS(ROWS)
  ) qload (
      .clk(clk),
      .rst_n(rst_n),
      .part(part),
      .query_rd(query_rd),
      .query(query),
      .retire(retire),
      .err(err),
      .job_kill(job_kill)
  );

endmodule
