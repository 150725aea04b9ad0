module bza_pv
  import bza_pkg::*;
  import bza_compute_pkg::*;
#(
    parameter int unsigned ROWS = MAX_ROWS
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [TOKEN_BITS-1:0] v_data,

    bza_prob_if.sink   prob_in,
    bza_drain_if.array drain
);

  localparam int unsigned DRAIN_ROW_W = $clog2(ROWS);

  // v data, registered and decoded once for every row
  logic                                 valid_q0;
  logic                                 last_q0;
  logic [        TOKEN_BITS-1:0]        value_q0;
  logic [HEAD_DIM-1:0][KV_MANT_W-1:0] v_mant_q0;
  logic [HEAD_DIM-1:0][ KV_EXP_W-1:0] v_exp_q0;
  logic [          HEAD_DIM-1:0]        v_neg_q0;
  logic [          HEAD_DIM-1:0]        v_live_q0;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_q0 <= 1'b0;
    else valid_q0 <= prob_in.valid;
    last_q0  <= prob_in.tok.last;
    value_q0 <= v_data;
  end

  always_comb begin
    for (int unsigned d = 0; d < HEAD_DIM; d++) begin
      logic [FP8_W-1:0] code;
      code = value_q0[d*FP8_W+:FP8_W];
      v_neg_q0[d] = code[FP8_W-1];
      v_mant_q0[d] = e4m3_mant(code[FP8_W-2:0]);
      v_exp_q0[d] = e4m3_exp(code[FP8_W-2-:KV_EXP_W]);
      v_live_q0[d] = v_mant_q0[d] != '0;
    end
  end

  logic [HEAD_DIM-1:0][KV_EXP_W-1:0] v_exp_q1;
  logic [         HEAD_DIM-1:0]       v_live_q1;

  always_ff @(posedge clk) begin
    v_exp_q1  <= v_exp_q0;
    v_live_q1 <= v_live_q0;
  end

  // rows
  acc_t       [LANES_PER_BEAT-1:0] row_acc  [ROWS];
  row_state_t                      row_state[ROWS];

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    bza_pv_row u_row (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (prob_in.valid),
        .in_first    (prob_in.tok.first),
        .in_last     (prob_in.tok.last),
        .in_kill     (prob_in.tok.kill),
        .in_live     (prob_in.term_valid[r]),
        .in_sig      (prob_in.term_sig[r]),
        .in_exp      (prob_in.term_exp[r]),
        .in_end_state(prob_in.end_state[r]),
        .v_mant_q0   (v_mant_q0),
        .v_exp_q0    (v_exp_q0),
        .v_neg_q0    (v_neg_q0),
        .v_exp_q1    (v_exp_q1),
        .v_live_q1   (v_live_q1),
        .rd_enable   (drain.rd_enable),
        .rd_hit      (drain.rd_row == DRAIN_ROW_W'(r)),
        .rd_quarter  (drain.rd_quarter),
        .read_acc    (row_acc[r]),
        .read_state  (row_state[r])
    );
  end

  // drain set
  logic   end_q        [1:PV_DRAIN_STAGES];
  logic   drain_valid_q;
  logic   drain_kill_q;
  token_t drain_tok_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned s = 1; s <= PV_DRAIN_STAGES; s++) end_q[s] <= 1'b0;
    end else begin
      end_q[1] <= valid_q0 && last_q0;
      for (int unsigned s = 2; s <= PV_DRAIN_STAGES; s++) end_q[s] <= end_q[s-1];
    end
  end

  // Free wins over the load, because drain.valid is already set in the load cycle and a
  // reader may free the set in that cycle. A load never meets the free of an older set.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_valid_q <= 1'b0;
    end else if (drain.free) begin
      drain_valid_q <= 1'b0;
    end else if (end_q[PV_DRAIN_STAGES]) begin
      drain_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (prob_in.valid && prob_in.tok.last) begin
      drain_kill_q <= prob_in.tok.kill;
      drain_tok_q  <= prob_in.tok;
    end
  end

  // row select, second stage of the drain read, as one balanced or per bit
  localparam int unsigned PICK_W = LANES_PER_BEAT * $bits(acc_t) + $bits(row_state_t);

  logic [PICK_W-1:0] row_pick   [ROWS];
  logic [  ROWS-1:0] pick_column[PICK_W];
  logic [PICK_W-1:0] pick;

  always_comb begin
    for (int unsigned r = 0; r < ROWS; r++) row_pick[r] = {row_acc[r], row_state[r]};
    for (int unsigned k = 0; k < PICK_W; k++) begin
      for (int unsigned r = 0; r < ROWS; r++) pick_column[k][r] = row_pick[r][k];
      pick[k] = |pick_column[k];
    end
  end

  always_ff @(posedge clk) begin
    if (drain.rd_enable) begin
      for (int unsigned i = 0; i < LANES_PER_BEAT; i++) begin
        drain.rd_acc[i] <= pick[$bits(row_state_t)+i*$bits(acc_t)+:$bits(acc_t)];
      end
      drain.rd_state <= pick[$bits(row_state_t)-1:0];
    end
  end

  // valid already in the load cycle, so the first read reaches its data as the copy
  // settles and the two-stage read adds nothing to the drain turnaround
  assign drain.valid = drain_valid_q || end_q[PV_DRAIN_STAGES];
  assign drain.kill  = drain_kill_q;
  assign drain.tok   = drain_tok_q;

endmodule
