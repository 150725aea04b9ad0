interface bza_err_if;
  import bza_pkg::*;

  logic              valid;
  logic              ready;
  logic [JOB_W-1:0]  job;
  status_e           status;
  logic [ADDR_W-1:0] addr;

  modport source(output valid, input ready, output job, output status, output addr);
  modport sink(input valid, output ready, input job, input status, input addr);
endinterface
