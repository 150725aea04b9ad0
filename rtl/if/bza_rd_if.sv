// metadata read channel between one requester and the read hub
interface bza_rd_if;
  import bza_pkg::*;

  logic                  req_valid;
  logic                  req_ready;
  logic [ADDR_W-1:0]     req_addr;
  logic [4:0]            req_beats_m1;
  logic                  req_narrow;
  logic [JOB_W-1:0]      req_job;
  logic                  req_check;
  logic                  rsp_valid;
  logic                  rsp_ready;
  logic [AXI_DATA_W-1:0] rsp_data;
  logic                  rsp_last;
  logic                  rsp_err;

  modport requester(
      output req_valid,
      input req_ready,
      output req_addr,
      output req_beats_m1,
      output req_narrow,
      output req_job,
      output req_check,
      input rsp_valid,
      output rsp_ready,
      input rsp_data,
      input rsp_last,
      input rsp_err
  );

  modport hub(
      input req_valid,
      output req_ready,
      input req_addr,
      input req_beats_m1,
      input req_narrow,
      input req_job,
      input req_check,
      output rsp_valid,
      input rsp_ready,
      output rsp_data,
      output rsp_last,
      output rsp_err
  );
endinterface
