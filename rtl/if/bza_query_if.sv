// query loader writes the shadow Q set and commits it with the pre-scale factor
interface bza_query_if #(
    parameter int unsigned ROWS = bza_pkg::MAX_ROWS
);
  import bza_pkg::*;

  logic                         wr_valid;
  logic [$clog2(ROWS)-1:0]      wr_row;
  logic [QUARTER_W-1:0]         wr_quarter;
  logic [AXI_DATA_W-1:0]        wr_data;
  logic                         commit;
  factor_t                      factor;
  logic                         shadow_free;

  modport loader(
      output wr_valid,
      output wr_row,
      output wr_quarter,
      output wr_data,
      output commit,
      output factor,
      input shadow_free
  );
  modport array(
      input wr_valid,
      input wr_row,
      input wr_quarter,
      input wr_data,
      input commit,
      input factor,
      output shadow_free
  );
  modport credit(input commit);
endinterface
