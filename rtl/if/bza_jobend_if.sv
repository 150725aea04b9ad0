// the scheduler's word that a job has no partition or transfer left
interface bza_jobend_if;
  import bza_pkg::*;

  logic             valid;
  logic [JOB_W-1:0] job;
  status_e          status;

  modport source(output valid, output job, output status);
  modport sink(input valid, input job, input status);
endinterface
