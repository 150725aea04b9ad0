module bza_wb_comb
  import bza_pkg::*;
  import bza_wb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic [JOB_W-1:0] start_job,
    input logic [QTOK_W-1:0] start_qtok,
    input logic [PART_CNT_W-1:0] start_count,
    input logic [ADDR_W-1:0] start_scratch,
    input logic [ADDR_W-1:0] start_out_ptr,
    input logic [SLOT_W-1:0] start_slot,
    input logic killed,
    output logic busy,
    output logic done,
    output logic [ROW_W-1:0] max_row,
    input logic max_valid,
    input logic signed [REF_MAX_W-1:0] max_value,
    bza_rd_if.requester rd,
    output logic error_valid,
    output logic [ADDR_W-1:0] error_addr,
    input logic error_stall,
    output logic out_valid,
    output quarter_t out_meta,
    output fp64_t out_sum,
    output fp64_t out_acc[LANES_PER_BEAT],
    input logic out_take
);

  localparam int unsigned UNIT_BEATS = SCRATCH_ROW_BEATS;
  localparam int unsigned BUDGET_W = $clog2(COMB_MAX_BEATS + 1);
  localparam int unsigned REQS_W = $clog2(COMB_MAX_REQS + 1);
  localparam int unsigned UNIT_W = $clog2(UNIT_BEATS + 1);
  localparam int unsigned GROUP_W = $clog2(COMB_GROUPS);
  localparam int unsigned ADDER_LATENCY = 5;
  localparam int unsigned ROW_OFFSET = SCRATCH_ROW_BYTES;
  localparam int unsigned PART_OFFSET = SCRATCH_PART_BYTES;

  typedef enum logic [1:0] {
    PH_IDLE,
    PH_MERGE,
    PH_DRAIN,
    PH_PRESENT
  } phase_e;

  phase_e phase;
  logic [QTOK_W-1:0] qtok;
  logic [PART_CNT_W-1:0] count;
  logic [ADDR_W-1:0] out_ptr;
  logic [SLOT_W-1:0] slot;
  logic [ROW_W-1:0] last_row;

  always_ff @(posedge clk) begin
    if (start) begin
      qtok <= start_qtok;
      count <= start_count;
      out_ptr <= start_out_ptr;
      slot <= start_slot;
      last_row <= ROW_W'(GROUP_HEADS * start_qtok - 1);
    end
  end

  assign busy = phase != PH_IDLE;

  // request generator, one unit per row and partition
  // A kill stops the generator for good. The kill is lifted once the job has ended, and a
  // generator left active would then issue the rest of the old job's reads.
  logic gen_active;
  logic [ROW_W-1:0] gen_row;
  logic [PART_CNT_W-1:0] gen_part;
  logic [ADDR_W-1:0] gen_row_base;
  logic [ADDR_W-1:0] gen_unit;
  logic [ADDR_W-1:0] gen_addr;
  logic [UNIT_W-1:0] gen_left;
  logic [BUDGET_W-1:0] pending_beats;
  logic [REQS_W-1:0] pending_reqs;
  logic [6:0] to_boundary;
  logic [UNIT_W-1:0] gen_beats;
  logic gen_load;
  logic gen_unit_end;
  logic gen_row_end;
  logic consume;
  logic consume_last;

  assign to_boundary = 7'd64 - 7'(gen_addr[11:6]);
  assign gen_beats = 7'(gen_left) <= to_boundary ? gen_left : UNIT_W'(to_boundary);
  assign gen_load = gen_active && !killed && (!rd.req_valid || rd.req_ready) &&
      pending_reqs < REQS_W'(COMB_MAX_REQS) &&
      (BUDGET_W + 1)'(pending_beats) + (BUDGET_W + 1)'(gen_beats) <= (BUDGET_W + 1)'(COMB_MAX_BEATS);
  assign gen_unit_end = gen_beats == gen_left;
  assign gen_row_end = gen_part == count - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen_active <= 1'b0;
    end else if (start) begin
      gen_active <= 1'b1;
    end else if (killed || (gen_load && gen_unit_end && gen_row_end && gen_row == last_row)) begin
      gen_active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      gen_row <= '0;
      gen_part <= '0;
      gen_row_base <= start_scratch;
      gen_unit <= start_scratch;
      gen_addr <= start_scratch;
      gen_left <= UNIT_W'(UNIT_BEATS);
    end else if (gen_load) begin
      if (!gen_unit_end) begin
        gen_addr <= gen_addr + ADDR_W'({gen_beats, 6'd0});
        gen_left <= gen_left - gen_beats;
      end else if (!gen_row_end) begin
        gen_part <= gen_part + 1'b1;
        gen_unit <= gen_unit + ADDR_W'(PART_OFFSET);
        gen_addr <= gen_unit + ADDR_W'(PART_OFFSET);
        gen_left <= UNIT_W'(UNIT_BEATS);
      end else begin
        gen_part <= '0;
        gen_row <= gen_row + 1'b1;
        gen_row_base <= gen_row_base + ADDR_W'(ROW_OFFSET);
        gen_unit <= gen_row_base + ADDR_W'(ROW_OFFSET);
        gen_addr <= gen_row_base + ADDR_W'(ROW_OFFSET);
        gen_left <= UNIT_W'(UNIT_BEATS);
      end
    end
  end

  logic req_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
    end else if (gen_load) begin
      req_valid <= 1'b1;
    end else if (rd.req_ready) begin
      req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (gen_load) begin
      rd.req_addr <= gen_addr;
      rd.req_beats_m1 <= 5'(gen_beats - 1'b1);
    end
    if (start) begin
      rd.req_job <= start_job;
    end
  end

  assign rd.req_valid  = rst_n && req_valid;
  assign rd.req_narrow = 1'b0;
  assign rd.req_check  = 1'b1;

  // addresses of requests in flight, for error reports
  logic [ADDR_W-1:0] req_addr_q[COMB_MAX_REQS];
  logic [$clog2(COMB_MAX_REQS)-1:0] req_wr;
  logic [$clog2(COMB_MAX_REQS)-1:0] req_rd;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_wr <= '0;
      req_rd <= '0;
      pending_reqs <= '0;
      pending_beats <= '0;
    end else begin
      if (gen_load) begin
        req_wr <= req_wr + 1'b1;
      end
      if (consume_last) begin
        req_rd <= req_rd + 1'b1;
      end
      pending_reqs  <= pending_reqs + REQS_W'(gen_load) - REQS_W'(consume_last);
      pending_beats <= pending_beats + (gen_load ? BUDGET_W'(gen_beats) : '0) - BUDGET_W'(consume);
    end
  end

  always_ff @(posedge clk) begin
    if (gen_load) begin
      req_addr_q[req_wr] <= gen_addr;
    end
  end

  // responses
  logic [UNIT_W-1:0] beat;
  logic [PART_CNT_W-1:0] part;
  logic [ROW_W-1:0] row;
  logic row_merged;
  logic flush;

  assign rd.rsp_ready = rst_n && phase == PH_MERGE && !(rd.rsp_err && error_stall);
  assign consume = rd.rsp_valid && rd.rsp_ready;
  assign consume_last = consume && rd.rsp_last;
  assign error_valid = consume && rd.rsp_err;
  assign error_addr = req_addr_q[req_rd];
  assign max_row = row;

  // a killed job drops its outstanding beats and then emits its remaining rows unmerged
  assign flush = killed && pending_beats == '0 && !rd.req_valid;
  assign row_merged = (consume && beat == UNIT_W'(UNIT_BEATS - 1) && part == count - 1'b1) ||
      (phase == PH_MERGE && flush);

  // header decode and skip rule
  logic c0_valid;
  logic c0_header;
  logic [GROUP_W-1:0] c0_group;
  logic [AXI_DATA_W-1:0] c0_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c0_valid <= 1'b0;
    end else begin
      c0_valid <= consume && !killed;
    end
  end

  always_ff @(posedge clk) begin
    if (consume) begin
      c0_header <= beat == '0;
      c0_group  <= GROUP_W'(beat - 1'b1);
      c0_data   <= rd.rsp_data;
    end
  end

  // only the integer part of M is read
  /* verilator lint_off UNUSEDSIGNAL */
  fp64_t header_max;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FP64_EXP_W-1:0] max_exp;
  logic [REF_MAX_W:0] max_abs;
  logic signed [REF_MAX_W+1:0] partial_max;
  logic signed [REF_MAX_W+2:0] header_diff;
  logic header_skip;

  assign header_max = c0_data[0+:FP64_W];
  assign max_exp = header_max[62:52];

  always_comb begin
    if (max_exp < FP64_EXP_W'(FP64_BIAS)) begin
      max_abs = '0;
    end else if (max_exp > FP64_EXP_W'(FP64_BIAS + REF_MAX_W)) begin
      max_abs = '1;
    end else begin
      max_abs = {1'b1, header_max[51-:REF_MAX_W]} >> (FP64_EXP_W'(FP64_BIAS + REF_MAX_W) - max_exp);
    end
    partial_max = header_max[63] ? -$signed({1'b0, max_abs}) : $signed({1'b0, max_abs});
    header_diff = (REF_MAX_W + 3)'(partial_max) - (REF_MAX_W + 3)'(max_value);
    header_skip = max_exp == '1 || !max_valid || header_diff < (REF_MAX_W + 3)'(SKIP_LIMIT);
  end

  logic signed [REF_MAX_W+2:0] unit_diff;
  logic unit_skip;

  always_ff @(posedge clk) begin
    if (c0_valid && c0_header) begin
      unit_diff <= header_diff;
      unit_skip <= header_skip;
    end
  end

  logic c1_valid;
  logic c1_header;
  logic [GROUP_W-1:0] c1_group;
  logic [AXI_DATA_W-1:0] c1_data;
  // scaling uses the low bits, legal differences lie within -700 and 0
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [REF_MAX_W+2:0] c1_diff;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c1_valid <= 1'b0;
    end else begin
      c1_valid <= c0_valid && !(c0_header ? header_skip : unit_skip);
    end
  end

  always_ff @(posedge clk) begin
    c1_header <= c0_header;
    c1_group  <= c0_group;
    c1_data   <= c0_data;
    c1_diff   <= c0_header ? header_diff : unit_diff;
  end

  // scale by 2^(M - M*) and read the merge words
  typedef struct packed {
    logic sign;
    logic zero;
    logic normal;
    logic [FP64_EXP_W-1:0] exp;
    logic [5:0] shift;
    logic [FP64_FRAC_W-1:0] frac;
  } scaled_t;

  logic [COMB_GROUPS-1:0][WORDS_PER_BEAT-1:0][FP64_W-1:0] merge_acc;
  logic [COMB_GROUPS-1:0] merge_acc_set;
  fp64_t merge_sum;
  logic merge_sum_set;
  scaled_t scaled[WORDS_PER_BEAT];
  fp64_t current[WORDS_PER_BEAT];
  logic [WORDS_PER_BEAT-1:0] lane_valid;

  always_comb begin
    for (int word = 0; word < WORDS_PER_BEAT; word++) begin
      automatic fp64_t value = c1_data[word*FP64_W+:FP64_W];
      automatic logic signed [FP64_EXP_W+2:0] scaled_exp;
      scaled_exp = $signed({3'b000, value[62:52]}) + (FP64_EXP_W + 3)'(c1_diff);
      scaled[word].sign = value[63];
      scaled[word].zero = value[62:52] == '0;
      scaled[word].normal = scaled_exp > 0;
      scaled[word].exp = scaled_exp[FP64_EXP_W-1:0];
      scaled[word].shift = scaled_exp < -14'sd61 ? 6'd63 : 6'(14'sd1 - scaled_exp);
      scaled[word].frac = value[51:0];
      if (c1_header) begin
        current[word] = merge_sum_set ? merge_sum : '0;
      end else begin
        current[word] = merge_acc_set[c1_group] ? merge_acc[c1_group][word] : '0;
      end
    end
    if (c1_header) begin
      lane_valid = WORDS_PER_BEAT'(c1_valid) << 1;
    end else begin
      lane_valid = {WORDS_PER_BEAT{c1_valid}};
    end
  end

  logic [WORDS_PER_BEAT-1:0] c2_valid;
  logic c2_header;
  logic [GROUP_W-1:0] c2_group;
  scaled_t c2_scaled[WORDS_PER_BEAT];
  fp64_t c2_current[WORDS_PER_BEAT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c2_valid <= '0;
    end else begin
      c2_valid <= lane_valid;
    end
  end

  always_ff @(posedge clk) begin
    c2_header  <= c1_header;
    c2_group   <= c1_group;
    c2_scaled  <= scaled;
    c2_current <= current;
  end

  // a scaled value below the normal range is rounded to a subnormal
  fp64_t addend[WORDS_PER_BEAT];

  always_comb begin
    for (int word = 0; word < WORDS_PER_BEAT; word++) begin
      automatic scaled_t value = c2_scaled[word];
      automatic logic [127:0] wide = {1'b1, value.frac, 75'd0} >> value.shift;
      automatic logic [FP64_FRAC_W:0] whole = wide[127:75];
      automatic logic up = wide[74] && (wide[73:0] != '0 || whole[0]);
      automatic logic [FP64_FRAC_W:0] rounded = whole + (FP64_FRAC_W + 1)'(up);
      if (value.zero) begin
        addend[word] = '0;
      end else if (value.normal) begin
        addend[word] = {value.sign, value.exp, value.frac};
      end else begin
        addend[word] = {value.sign, 10'd0, rounded};
      end
    end
  end

  logic [WORDS_PER_BEAT-1:0] c3_valid;
  logic c3_header;
  logic [GROUP_W-1:0] c3_group;
  fp64_t c3_addend[WORDS_PER_BEAT];
  fp64_t c3_current[WORDS_PER_BEAT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c3_valid <= '0;
    end else begin
      c3_valid <= c2_valid;
    end
  end

  always_ff @(posedge clk) begin
    c3_header  <= c2_header;
    c3_group   <= c2_group;
    c3_addend  <= addend;
    c3_current <= c2_current;
  end

  logic [WORDS_PER_BEAT-1:0] result_valid;
  fp64_t result[WORDS_PER_BEAT];

  for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : g_adder
    bza_wb_fpadd u_add (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(c3_valid[word]),
        .in_a(c3_addend[word]),
        .in_b(c3_current[word]),
        .out_valid(result_valid[word]),
        .out_sum(result[word])
    );
  end

  logic [ADDER_LATENCY-1:0] tag_header;
  logic [GROUP_W-1:0] tag_group[ADDER_LATENCY];
  logic [ADDER_LATENCY-1:0] tag_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid <= '0;
    end else begin
      tag_valid <= {tag_valid[ADDER_LATENCY-2:0], c3_valid != '0};
    end
  end

  always_ff @(posedge clk) begin
    tag_header   <= {tag_header[ADDER_LATENCY-2:0], c3_header};
    tag_group[0] <= c3_group;
    for (int stage = 1; stage < ADDER_LATENCY; stage++) begin
      tag_group[stage] <= tag_group[stage-1];
    end
  end

  // Write back. Each row of a partial arrives as one 17-beat unit, so two adds into
  // the same merge word are at least 17 cycles apart and never overlap in the adder.
  logic row_clear;

  always_ff @(posedge clk) begin
    if (!rst_n || row_clear) begin
      merge_acc_set <= '0;
      merge_sum_set <= 1'b0;
    end else if (tag_valid[ADDER_LATENCY-1]) begin
      if (tag_header[ADDER_LATENCY-1]) begin
        merge_sum_set <= 1'b1;
      end else begin
        merge_acc_set[tag_group[ADDER_LATENCY-1]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (result_valid[1] && tag_header[ADDER_LATENCY-1]) begin
      merge_sum <= result[1];
    end
    for (int word = 0; word < WORDS_PER_BEAT; word++) begin
      if (result_valid[word] && !tag_header[ADDER_LATENCY-1]) begin
        merge_acc[tag_group[ADDER_LATENCY-1]][word] <= result[word];
      end
    end
  end

  // phases
  logic [QUARTER_W-1:0] quarter;
  logic in_flight;

  assign in_flight = c0_valid || c1_valid || c2_valid != '0 || c3_valid != '0 || tag_valid != '0;
  assign row_clear = out_take && quarter == '1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= PH_IDLE;
    end else begin
      unique case (phase)
        PH_IDLE: begin
          if (start) begin
            phase <= PH_MERGE;
          end
        end
        PH_MERGE: begin
          if (row_merged) begin
            phase <= PH_DRAIN;
          end
        end
        PH_DRAIN: begin
          if (!in_flight) begin
            phase <= PH_PRESENT;
          end
        end
        default: begin
          if (row_clear) begin
            phase <= row == last_row ? PH_IDLE : PH_MERGE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      beat <= '0;
      part <= '0;
      row <= '0;
      quarter <= '0;
    end else begin
      if (consume) begin
        if (beat == UNIT_W'(UNIT_BEATS - 1)) begin
          beat <= '0;
          part <= part == count - 1'b1 ? '0 : part + 1'b1;
        end else begin
          beat <= beat + 1'b1;
        end
      end
      if (out_take) begin
        quarter <= quarter + 1'b1;
      end
      if (row_clear) begin
        row  <= row + 1'b1;
        beat <= '0;
        part <= '0;
      end
    end
  end

  assign done = row_clear && row == last_row;

  // merged quarter to the divider
  assign out_valid = phase == PH_PRESENT;
  assign out_sum = merge_sum_set ? merge_sum : '0;
  assign out_meta = '{
          slot: slot,
          combined: 1'b1,
          row: row,
          quarter: quarter,
          last_row: row == last_row,
          qtok: qtok,
          out_ptr: out_ptr,
          ref_max: max_valid ? max_value : '0
      };

  always_comb begin
    for (int lane = 0; lane < LANES_PER_BEAT; lane++) begin
      automatic int group = 4 * int'(quarter) + lane / WORDS_PER_BEAT;
      out_acc[lane] = merge_acc_set[group] ? merge_acc[group][lane%WORDS_PER_BEAT] : '0;
    end
  end

endmodule
