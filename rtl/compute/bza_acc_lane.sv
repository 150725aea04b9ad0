module bza_acc_lane
  import bza_pkg::*;
  import bza_compute_pkg::*;
#(
    parameter int unsigned LANES = 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         cur_first,
    input  logic        [     LANES-1:0] cur_live,
    input  logic signed [ACC_TERM_W-1:0] cur_term [LANES],
    input  logic signed [ ACC_EXP_W-1:0] cur_exp  [LANES],
    input  logic signed [ ACC_EXP_W-1:0] nxt_exp  [LANES],
    output acc_t                         acc      [LANES]
);

  localparam int unsigned DIFF_FULL_W = ACC_EXP_W + 1;
  localparam int signed DIFF_MAX = 2 ** (ACC_DIFF_W - 1) - 1;
  localparam int signed DIFF_MIN = -(2 ** (ACC_DIFF_W - 1));

  function automatic logic signed [ACC_DIFF_W-1:0] clamp_diff(
      input logic signed [DIFF_FULL_W-1:0] value);
    if (value > DIFF_FULL_W'(DIFF_MAX)) return ACC_DIFF_W'(DIFF_MAX);
    if (value < DIFF_FULL_W'(DIFF_MIN)) return ACC_DIFF_W'(DIFF_MIN);
    return value[ACC_DIFF_W-1:0];
  endfunction

  logic        [     LANES-1:0] empty_q;
  logic signed [     ACC_W-1:0] value_q    [LANES];
  logic signed [ ACC_EXP_W-1:0] exp_q      [LANES];
  logic signed [ACC_DIFF_W-1:0] diff_q     [LANES];
  logic        [     LANES-1:0] start;
  logic        [     LANES-1:0] grow;
  logic        [     LANES-1:0] term_wins;
  logic        [     ACC_W-1:0] upper      [LANES];
  logic        [     ACC_W-1:0] lower      [LANES];
  logic        [     ACC_W-1:0] aligned_sum[LANES];
  logic signed [ACC_DIFF_W-1:0] diff_next  [LANES];

  // the exponent difference cur_exp - exp was formed a cycle ahead, clamped to [-64, 63],
  // so the loop holds only the select, the alignment shift and the add
  always_comb begin
    for (int unsigned i = 0; i < LANES; i++) begin
      logic                          diff_ge1;
      logic                          diff_ge2;
      logic        [ ACC_DIFF_W-1:0] lower_shift;
      logic signed [      ACC_W-1:0] term_wide;
      logic signed [DIFF_FULL_W-1:0] ahead_keep;

      start[i] = empty_q[i] || cur_first;
      grow[i] = value_q[i][ACC_W-1:ACC_GROW_BIT] != '0 && value_q[i][ACC_W-1:ACC_GROW_BIT] != '1;
      diff_ge1 = !diff_q[i][ACC_DIFF_W-1] && diff_q[i] != '0;
      diff_ge2 = !diff_q[i][ACC_DIFF_W-1] && diff_q[i][ACC_DIFF_W-2:1] != '0;
      term_wins[i] = diff_ge2 || (diff_ge1 && !grow[i]);

      // align the operand with the smaller exponent
      term_wide = ACC_W'(cur_term[i]);
      if (term_wins[i]) lower_shift = diff_q[i];
      else if (grow[i]) lower_shift = ACC_DIFF_W'(1) - diff_q[i];
      else lower_shift = -diff_q[i];
      upper[i]   = term_wins[i] ? term_wide : value_q[i] >>> grow[i];
      lower[i]   = (term_wins[i] ? value_q[i] : term_wide) >>> lower_shift;

      // difference for the next term against each possible next exponent
      ahead_keep = DIFF_FULL_W'(nxt_exp[i]) - DIFF_FULL_W'(exp_q[i]);
      if (!cur_live[i]) diff_next[i] = clamp_diff(ahead_keep);
      else if (start[i] || term_wins[i])
        diff_next[i] = clamp_diff(DIFF_FULL_W'(nxt_exp[i]) - DIFF_FULL_W'(cur_exp[i]));
      else if (grow[i]) diff_next[i] = clamp_diff(ahead_keep - DIFF_FULL_W'(1));
      else diff_next[i] = clamp_diff(ahead_keep);
    end
  end

  bza_prefix_add #(
      .WIDTH(ACC_W),
      .LANES(LANES)
  ) u_add (
      .a  (upper),
      .b  (lower),
      .sum(aligned_sum)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) empty_q <= '1;
    else empty_q <= (empty_q | {LANES{cur_first}}) & ~cur_live;
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < LANES; i++) begin
      diff_q[i] <= diff_next[i];
      if (cur_live[i]) begin
        if (start[i]) begin
          value_q[i] <= ACC_W'(cur_term[i]);
          exp_q[i]   <= cur_exp[i];
        end else begin
          value_q[i] <= aligned_sum[i];
          exp_q[i]   <= term_wins[i] ? cur_exp[i] : exp_q[i] + ACC_EXP_W'(grow[i]);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < LANES; i++) begin
      acc[i] = '{empty: empty_q[i], value: value_q[i], exp: exp_q[i]};
    end
  end

endmodule
