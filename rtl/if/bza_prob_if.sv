// per-row terms for the PV array, already carrying the row's exponent offset
interface bza_prob_if #(
    parameter int unsigned ROWS = bza_pkg::MAX_ROWS
);
  import bza_pkg::*;

  logic                        valid;
  token_t                      tok;
  logic [ROWS-1:0]             term_valid;
  logic [SIG_W-1:0]            term_sig [ROWS];
  logic signed [ACC_EXP_W-1:0] term_exp [ROWS];
  row_state_t                  end_state [ROWS];

  modport source(output valid, output tok, output term_valid, output term_sig, output term_exp,
                 output end_state);
  modport sink(input valid, input tok, input term_valid, input term_sig, input term_exp,
               input end_state);
endinterface
