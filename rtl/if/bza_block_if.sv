interface bza_block_if;
  import bza_pkg::*;

  logic   valid;
  logic   ready;
  block_t block;

  modport source(output valid, input ready, output block);
  modport sink(input valid, output ready, input block);
endinterface
