// one check port of the pending-write tracker
interface bza_track_if;
  import bza_pkg::*;

  logic              valid;
  logic [JOB_W-1:0]  job;
  logic [ADDR_W-1:0] first;
  logic [ADDR_W-1:0] last;
  logic              hold;

  modport client(output valid, output job, output first, output last, input hold);
  modport tracker(input valid, input job, input first, input last, output hold);
endinterface
