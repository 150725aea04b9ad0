// one pulse per partition that enters the fetch path, in release order
interface bza_grant_if;
  import bza_pkg::*;

  logic             valid;
  logic [JOB_W-1:0] job;

  modport source(output valid, output job);
  modport sink(input valid, input job);
endinterface
