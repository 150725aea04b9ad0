// drained partition held for the write-back unit, read a quarter row at a time
interface bza_drain_if #(
    parameter int unsigned ROWS = bza_pkg::MAX_ROWS
);
  import bza_pkg::*;

  logic                    valid;
  logic                    kill;
  token_t                  tok;
  logic [$clog2(ROWS)-1:0] rd_row;
  logic [QUARTER_W-1:0]    rd_quarter;
  logic                    rd_enable;
  acc_t                    rd_acc [LANES_PER_BEAT];
  row_state_t              rd_state;
  logic                    free;

  modport array(
      output valid,
      output kill,
      output tok,
      input rd_row,
      input rd_quarter,
      input rd_enable,
      output rd_acc,
      output rd_state,
      input free
  );
  modport reader(
      input valid,
      input kill,
      input tok,
      output rd_row,
      output rd_quarter,
      output rd_enable,
      input rd_acc,
      input rd_state,
      output free
  );
  modport credit(input free);
endinterface
