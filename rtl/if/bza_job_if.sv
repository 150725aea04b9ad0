interface bza_job_if;
  import bza_pkg::*;

  logic valid;
  logic ready;
  job_t job;

  modport source(output valid, input ready, output job);
  modport sink(input valid, output ready, input job);
endinterface
