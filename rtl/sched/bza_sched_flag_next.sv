module bza_sched_flag_next
  import bza_pkg::*;
#(
    parameter int unsigned FLAG_SETS = 3
) (
    input  logic                            current,
    input  logic [    SEQ_W-1:0]            seq,
    input  logic [FLAG_SETS-1:0]            set_valid,
    input  logic [FLAG_SETS-1:0][SEQ_W-1:0] set_seq,
    input  logic                            clear_valid,
    input  logic [    SEQ_W-1:0]            clear_seq,
    output logic                            next
);

  // a set wins over a clear of the same sequence in the same cycle
  always_comb begin
    next = current && !(clear_valid && clear_seq == seq);
    for (int k = 0; k < FLAG_SETS; k++) begin
      if (set_valid[k] && set_seq[k] == seq) next = 1'b1;
    end
  end

endmodule
