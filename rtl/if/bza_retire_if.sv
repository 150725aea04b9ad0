// one pulse per partition that a unit has finished with
interface bza_retire_if;
  import bza_pkg::*;

  logic             valid;
  logic [JOB_W-1:0] job;

  modport source(output valid, output job);
  modport sink(input valid, input job);
endinterface
