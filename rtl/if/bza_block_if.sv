interface bza_block_if;
  import bza_pkg::*;

  logic                valid;
  logic                ready;
  block_t              block;

  // one scale pair per taken memory block record, in record order
  logic                scale_valid;
  logic   [FP32_W-1:0] k_scale;
  logic   [FP32_W-1:0] v_scale;
  logic                scale_bad;

  modport source(
      output valid,
      input ready,
      output block,
      output scale_valid,
      output k_scale,
      output v_scale,
      output scale_bad
  );

  modport sink(
      input valid,
      output ready,
      input block,
      input scale_valid,
      input k_scale,
      input v_scale,
      input scale_bad
  );
endinterface
