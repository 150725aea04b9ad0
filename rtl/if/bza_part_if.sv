interface bza_part_if;
  import bza_pkg::*;

  logic  valid;
  logic  ready;
  part_t part;

  modport source(output valid, input ready, output part);
  modport sink(input valid, output ready, input part);
endinterface
