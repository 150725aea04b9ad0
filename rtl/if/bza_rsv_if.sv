// reservations of the append path in the pending-write tracker
interface bza_rsv_if;
  import bza_pkg::*;

  // one address range per handshake
  logic              valid;
  logic              ready;
  logic [JOB_W-1:0]  job;
  logic [ADDR_W-1:0] first;
  logic [ADDR_W-1:0] last;
  logic [TRACK_W-1:0] entry;

  // write response returned for one entry
  logic               free_valid;
  logic [TRACK_W-1:0] free_entry;

  // failed append gives up every entry of the job
  logic             release_valid;
  logic [JOB_W-1:0] release_job;

  modport append(
      output valid,
      input ready,
      output job,
      output first,
      output last,
      input entry,
      output free_valid,
      output free_entry,
      output release_valid,
      output release_job
  );

  modport tracker(
      input valid,
      output ready,
      input job,
      input first,
      input last,
      output entry,
      input free_valid,
      input free_entry,
      input release_valid,
      input release_job
  );
endinterface
