module bza_wb_comb_merge
  import bza_pkg::*;
  import bza_wb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [1:0] in_valid,
    input logic [AXI_DATA_W-1:0] in_data[2],
    input logic in_mstar,
    input logic [RECORD_POS_W-1:0] in_pos[2],
    input logic in_row_end,
    output logic busy,
    output logic row_ready,
    input logic row_move,
    input logic row_clear,
    input logic [QUARTER_W-1:0] out_quarter,
    output fp64_t out_sum,
    output fp64_t out_acc[LANES_PER_BEAT],
    output logic signed [REF_MAX_W-1:0] out_max
);

  localparam int unsigned LANES = 2;
  localparam int unsigned GROUP_W = $clog2(COMB_GROUPS);
  localparam int unsigned DIFF_W = REF_MAX_W + 2;
  localparam int unsigned ADDER_LATENCY = 5;
  localparam int unsigned ROW_END_DELAY = 3 + ADDER_LATENCY;
  localparam int unsigned SUM_WORD = 1;

  // integer part of a reference maximum held as FP64, minus infinity flagged apart
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic signed [DIFF_W-1:0] max_integer(input fp64_t value);
    logic [FP64_EXP_W-1:0] exp;
    logic [REF_MAX_W:0] magnitude;
    exp = value[62:52];
    if (exp < FP64_EXP_W'(FP64_BIAS)) begin
      magnitude = '0;
    end else if (exp > FP64_EXP_W'(FP64_BIAS + REF_MAX_W)) begin
      magnitude = '1;
    end else begin
      magnitude = {1'b1, value[51-:REF_MAX_W]} >> (FP64_EXP_W'(FP64_BIAS + REF_MAX_W) - exp);
    end
    return value[63] ? -$signed({1'b0, magnitude}) : $signed({1'b0, magnitude});
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // stage 1: record headers give the scale and skip decision of their record
  logic signed [DIFF_W-1:0] row_max;
  logic row_max_valid;
  logic signed [DIFF_W-1:0] record_diff;
  logic record_skip;
  logic [LANES-1:0] header;
  logic signed [DIFF_W-1:0] header_diff[LANES];
  logic [LANES-1:0] header_skip;
  logic signed [DIFF_W-1:0] lane_diff[LANES];
  logic [LANES-1:0] lane_skip;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_header
    fp64_t partial_max;

    assign partial_max = in_data[lane][0+:FP64_W];
    assign header[lane] = in_valid[lane] && !in_mstar && in_pos[lane] == '0;
    assign header_diff[lane] = max_integer(partial_max) - row_max;
    assign header_skip[lane] = partial_max[62:52] == '1 || !row_max_valid ||
        header_diff[lane] < DIFF_W'(SKIP_LIMIT);
  end

  always_comb begin
    lane_diff[0] = header[0] ? header_diff[0] : record_diff;
    lane_skip[0] = header[0] ? header_skip[0] : record_skip;
    lane_diff[1] = header[1] ? header_diff[1] : lane_diff[0];
    lane_skip[1] = header[1] ? header_skip[1] : lane_skip[0];
  end

  always_ff @(posedge clk) begin
    if (header[1]) begin
      record_diff <= header_diff[1];
      record_skip <= header_skip[1];
    end else if (header[0]) begin
      record_diff <= header_diff[0];
      record_skip <= header_skip[0];
    end
  end

  // M* comes alone, ahead of the row's records
  fp64_t row_max_word;

  assign row_max_word = in_data[0][MSTAR_WORD*FP64_W+:FP64_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_max_valid <= 1'b0;
    end else if (in_valid[0] && in_mstar) begin
      row_max_valid <= row_max_word[62:52] != '1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid[0] && in_mstar) begin
      row_max <= max_integer(row_max_word);
    end
  end

  logic [LANES-1:0] s2_valid;
  logic [LANES-1:0] s2_header;
  logic [GROUP_W-1:0] s2_group[LANES];
  logic [AXI_DATA_W-1:0] s2_data[LANES];
  logic signed [DIFF_W-1:0] s2_diff[LANES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        s2_valid[lane] <= in_valid[lane] && !in_mstar && !lane_skip[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      s2_header[lane] <= header[lane];
      s2_group[lane]  <= GROUP_W'(in_pos[lane] - 1'b1);
      s2_data[lane]   <= in_data[lane];
      s2_diff[lane]   <= lane_diff[lane];
    end
  end

  // stage 2: exponent of every word scaled by 2^(M - M*)
  typedef struct packed {
    logic sign;
    logic zero;
    logic normal;
    logic [FP64_EXP_W-1:0] exp;
    logic [5:0] shift;
    logic hidden;
    logic [FP64_FRAC_W-1:0] frac;
  } scaled_t;

  scaled_t scaled[LANES][WORDS_PER_BEAT];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int word = 0; word < WORDS_PER_BEAT; word++) begin
        automatic fp64_t value = s2_data[lane][word*FP64_W+:FP64_W];
        automatic logic hidden = value[62:52] != '0;
        automatic logic signed [FP64_EXP_W+2:0] scaled_exp;
        scaled_exp = $signed({3'b000, hidden ? value[62:52] : FP64_EXP_W'(1)}) +
            (FP64_EXP_W + 3)'(s2_diff[lane]);
        scaled[lane][word].sign = value[63];
        scaled[lane][word].zero = value[62:0] == '0;
        scaled[lane][word].normal = hidden && scaled_exp > 0;
        scaled[lane][word].exp = scaled_exp[FP64_EXP_W-1:0];
        scaled[lane][word].shift = scaled_exp < -14'sd61 ? 6'd63 : 6'(14'sd1 - scaled_exp);
        scaled[lane][word].hidden = hidden;
        scaled[lane][word].frac = value[51:0];
      end
    end
  end

  logic [LANES-1:0] s3_valid;
  logic [LANES-1:0] s3_header;
  logic [GROUP_W-1:0] s3_group[LANES];
  scaled_t s3_scaled[LANES][WORDS_PER_BEAT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= '0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    s3_header <= s2_header;
    s3_group  <= s2_group;
    s3_scaled <= scaled;
  end

  // stage 3: a scaled value below the normal range is rounded to a subnormal, and the merge
  // word it adds to is read
  fp64_t addend[LANES][WORDS_PER_BEAT];
  fp64_t merge_acc[COMB_GROUPS][WORDS_PER_BEAT];
  fp64_t merge_sum;
  fp64_t current[LANES][WORDS_PER_BEAT];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int word = 0; word < WORDS_PER_BEAT; word++) begin
        automatic scaled_t value = s3_scaled[lane][word];
        automatic logic [127:0] wide = {value.hidden, value.frac, 75'd0} >> value.shift;
        automatic logic [FP64_FRAC_W:0] whole = wide[127:75];
        automatic logic up = wide[74] && (wide[73:0] != '0 || whole[0]);
        automatic logic [FP64_FRAC_W:0] rounded = whole + (FP64_FRAC_W + 1)'(up);
        if (value.zero) begin
          addend[lane][word] = '0;
        end else if (value.normal) begin
          addend[lane][word] = {value.sign, value.exp, value.frac};
        end else begin
          addend[lane][word] = {value.sign, 10'd0, rounded};
        end
        current[lane][word] = s3_header[lane] ? merge_sum : merge_acc[s3_group[lane]][word];
      end
    end
  end

  logic [LANES-1:0] s4_valid;
  logic [LANES-1:0] s4_header;
  logic [GROUP_W-1:0] s4_group[LANES];
  fp64_t s4_addend[LANES][WORDS_PER_BEAT];
  fp64_t s4_current[LANES][WORDS_PER_BEAT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_valid <= '0;
    end else begin
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    s4_header  <= s3_header;
    s4_group   <= s3_group;
    s4_addend  <= addend;
    s4_current <= current;
  end

  // stage 4: 16 FP64 adders, two beats of eight words
  logic [WORDS_PER_BEAT-1:0] result_valid[LANES];
  fp64_t result[LANES][WORDS_PER_BEAT];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : g_adder
      bza_wb_fpadd u_add (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(s4_valid[lane] && (!s4_header[lane] || word == SUM_WORD)),
          .in_a(s4_addend[lane][word]),
          .in_b(s4_current[lane][word]),
          .out_valid(result_valid[lane][word]),
          .out_sum(result[lane][word])
      );
    end
  end

  logic [  LANES-1:0] tag_header[ADDER_LATENCY];
  logic [GROUP_W-1:0] tag_group [ADDER_LATENCY] [LANES];

  always_ff @(posedge clk) begin
    tag_header[0] <= s4_header;
    tag_group[0]  <= s4_group;
    for (int stage = 1; stage < ADDER_LATENCY; stage++) begin
      tag_header[stage] <= tag_header[stage-1];
      tag_group[stage]  <= tag_group[stage-1];
    end
  end

  // Write back. The same word of two consecutive records is 17 beats and so at least 8
  // cycles apart, longer than the 6 cycles from its read in stage 3 to its write.
  always_ff @(posedge clk) begin
    if (!rst_n || row_move || row_clear) begin
      merge_sum <= '0;
      for (int group = 0; group < COMB_GROUPS; group++) begin
        for (int word = 0; word < WORDS_PER_BEAT; word++) begin
          merge_acc[group][word] <= '0;
        end
      end
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (result_valid[lane][SUM_WORD] && tag_header[ADDER_LATENCY-1][lane]) begin
          merge_sum <= result[lane][SUM_WORD];
        end
        for (int word = 0; word < WORDS_PER_BEAT; word++) begin
          if (result_valid[lane][word] && !tag_header[ADDER_LATENCY-1][lane]) begin
            merge_acc[tag_group[ADDER_LATENCY-1][lane]][word] <= result[lane][word];
          end
        end
      end
    end
  end

  // the end of a row follows its last beat through every stage, skipped or not
  logic [ROW_END_DELAY-1:0] row_end_delay;
  logic [ROW_END_DELAY-1:0] stage_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_end_delay <= '0;
      stage_valid <= '0;
      row_ready <= 1'b0;
    end else begin
      row_end_delay <= {row_end_delay[ROW_END_DELAY-2:0], in_valid[0] && in_row_end};
      stage_valid   <= {stage_valid[ROW_END_DELAY-2:0], in_valid[0]};
      if (row_end_delay[ROW_END_DELAY-1]) begin
        row_ready <= 1'b1;
      end else if (row_move) begin
        row_ready <= 1'b0;
      end
    end
  end

  assign busy = in_valid[0] || stage_valid != '0;

  // present registers of the last complete row
  fp64_t present_acc[COMB_GROUPS][WORDS_PER_BEAT];
  fp64_t present_sum;
  logic signed [REF_MAX_W-1:0] present_max;

  always_ff @(posedge clk) begin
    if (row_move) begin
      present_acc <= merge_acc;
      present_sum <= merge_sum;
      present_max <= row_max_valid ? REF_MAX_W'(row_max) : '0;
    end
  end

  assign out_sum = present_sum;
  assign out_max = present_max;

  always_comb begin
    for (int lane = 0; lane < LANES_PER_BEAT; lane++) begin
      out_acc[lane] = present_acc[4*int'(out_quarter)+lane/WORDS_PER_BEAT][lane%WORDS_PER_BEAT];
    end
  end

endmodule
