// scratch reads of the combiner on one read port
interface bza_comb_rd_if;
  import bza_pkg::*;

  logic                  ar_valid;
  logic                  ar_ready;
  logic [  AXI_ID_W-1:0] ar_id;
  logic [    ADDR_W-1:0] ar_addr;
  logic [ AXI_LEN_W-1:0] ar_len;
  logic                  beat_valid;
  logic [  AXI_ID_W-1:0] beat_id;
  logic [AXI_DATA_W-1:0] beat_data;
  logic                  beat_err;
  logic                  beat_last;

  modport combiner(
      output ar_valid,
      input ar_ready,
      output ar_id,
      output ar_addr,
      output ar_len,
      input beat_valid,
      input beat_id,
      input beat_data,
      input beat_err,
      input beat_last
  );

  modport fetch(
      input ar_valid,
      output ar_ready,
      input ar_id,
      input ar_addr,
      input ar_len,
      output beat_valid,
      output beat_id,
      output beat_data,
      output beat_err,
      output beat_last
  );
endinterface
