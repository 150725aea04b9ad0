interface bza_score_if #(
    parameter int unsigned ROWS = bza_pkg::MAX_ROWS
);
  import bza_pkg::*;

  logic                     valid;
  token_t                   tok;
  logic signed [SCORE_W-1:0] score [ROWS];
  logic [ROWS-1:0]          masked;

  modport source(output valid, output tok, output score, output masked);
  modport sink(input valid, input tok, input score, input masked);
endinterface
