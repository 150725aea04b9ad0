// split jobs handed from the combine queue to the combiner, and the combiner's word back
interface bza_comb_if;
  import bza_pkg::*;

  logic                    start_valid;
  logic                    start_ready;
  logic [COMB_ENTRY_W-1:0] start_entry;
  logic [       JOB_W-1:0] start_job;
  logic [      QTOK_W-1:0] start_qtok;
  logic [  PART_CNT_W-1:0] start_count;
  logic [      ADDR_W-1:0] start_scratch;
  logic [      ADDR_W-1:0] start_out;
  logic [COMB_ENTRIES-1:0] stop;
  logic                    end_valid;
  logic [COMB_ENTRY_W-1:0] end_entry;
  logic                    error_valid;
  logic                    error_ready;
  logic [COMB_ENTRY_W-1:0] error_entry;
  logic [      ADDR_W-1:0] error_addr;

  modport queue(
      output start_valid,
      input start_ready,
      output start_entry,
      output start_job,
      output start_qtok,
      output start_count,
      output start_scratch,
      output start_out,
      output stop,
      input end_valid,
      input end_entry,
      input error_valid,
      output error_ready,
      input error_entry,
      input error_addr
  );
  modport combiner(
      input start_valid,
      output start_ready,
      input start_entry,
      input start_job,
      input start_qtok,
      input start_count,
      input start_scratch,
      input start_out,
      input stop,
      output end_valid,
      output end_entry,
      output error_valid,
      input error_ready,
      output error_entry,
      output error_addr
  );
endinterface
