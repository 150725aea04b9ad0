// token-ordered K stream into the score array and the V pull from the PV array
interface bza_kv_if;
  import bza_pkg::*;

  logic                  tok_valid;
  token_t                tok;
  logic [TOKEN_BITS-1:0] k_data;
  logic                  v_req;
  logic [TOKEN_BITS-1:0] v_data;

  modport source(output tok_valid, output tok, output k_data, input v_req, output v_data);
  modport score(input tok_valid, input tok, input k_data);
  modport puller(output v_req);
  modport v_sink(input v_data);
  modport compute(input tok_valid, input tok, input k_data, output v_req, input v_data);
endinterface
