module bza_wb_comb
  import bza_pkg::*;
  import bza_wb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    bza_comb_if.combiner comb,
    bza_rd_if.requester rd,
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
  localparam int unsigned BURST_W = $clog2(MAX_BURST_BEATS + 1);
  localparam int unsigned ADDR_SLOTS = 4;

  typedef enum logic [1:0] {
    PH_IDLE,
    PH_MERGE,
    PH_DRAIN,
    PH_PRESENT
  } phase_e;

  phase_e phase;
  logic busy;
  logic start;
  logic killed;
  logic done;
  logic [COMB_ENTRY_W-1:0] entry;
  logic [QTOK_W-1:0] qtok;
  logic [PART_CNT_W-1:0] count;
  logic [ADDR_W-1:0] out_ptr;
  logic [ROW_W-1:0] last_row;
  logic [STRIDE_W-1:0] row_beats;
  logic [ADDR_W-1:0] row_bytes;
  logic [ADDR_W-1:0] header_offset;

  assign busy = phase != PH_IDLE;
  assign comb.start_ready = rst_n && !busy;
  assign start = comb.start_valid && comb.start_ready;
  assign killed = comb.stop[entry];
  assign comb.end_valid = done;
  assign comb.end_entry = entry;

  // a row's records are contiguous, 17 beats each, and its M* sits in the last one
  always_ff @(posedge clk) begin
    if (start) begin
      entry <= comb.start_entry;
      qtok <= comb.start_qtok;
      count <= comb.start_count;
      out_ptr <= comb.start_out;
      last_row <= ROW_W'(GROUP_HEADS * comb.start_qtok - 1);
      row_beats <= record_beats(comb.start_count);
      row_bytes <= ADDR_W'(record_beats(comb.start_count)) << 6;
      header_offset <= (ADDR_W'(record_beats(comb.start_count)) << 6) - ADDR_W'(SCRATCH_ROW_BYTES);
    end
  end

  // request generator: the row's M* beat, then its records in bursts of up to 32 beats
  // A kill stops the generator for good. The kill is lifted once the job has ended, and a
  // generator left active would then issue the rest of the old job's reads.
  logic gen_active;
  logic gen_header;
  logic [ROW_W-1:0] gen_row;
  logic [ADDR_W-1:0] gen_row_base;
  logic [ADDR_W-1:0] gen_addr;
  logic [STRIDE_W-1:0] gen_left;
  logic [BUDGET_W-1:0] pending_beats;
  logic [REQS_W-1:0] pending_reqs;
  logic [6:0] to_boundary;
  logic [BURST_W-1:0] gen_beats;
  logic [ADDR_W-1:0] gen_req_addr;
  logic gen_load;
  logic gen_row_end;
  logic consume;
  logic consume_last;

  assign to_boundary = 7'd64 - 7'(gen_addr[11:6]);

  always_comb begin
    gen_beats = BURST_W'(MAX_BURST_BEATS);
    if (gen_left < STRIDE_W'(gen_beats)) begin
      gen_beats = BURST_W'(gen_left);
    end
    if (to_boundary < 7'(gen_beats)) begin
      gen_beats = BURST_W'(to_boundary);
    end
    if (gen_header) begin
      gen_beats = BURST_W'(1);
    end
  end

  assign gen_req_addr = gen_header ? gen_row_base + header_offset : gen_addr;
  assign gen_load = gen_active && !killed && (!rd.req_valid || rd.req_ready) &&
      pending_reqs < REQS_W'(COMB_MAX_REQS) &&
      (BUDGET_W + 1)'(pending_beats) + (BUDGET_W + 1)'(gen_beats) <= (BUDGET_W + 1)'(COMB_MAX_BEATS);
  assign gen_row_end = !gen_header && STRIDE_W'(gen_beats) == gen_left;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen_active <= 1'b0;
    end else if (start) begin
      gen_active <= 1'b1;
    end else if (killed || (gen_load && gen_row_end && gen_row == last_row)) begin
      gen_active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      gen_header <= 1'b1;
      gen_row <= '0;
      gen_row_base <= comb.start_scratch;
      gen_addr <= comb.start_scratch;
      gen_left <= record_beats(comb.start_count);
    end else if (gen_load) begin
      if (gen_header) begin
        gen_header <= 1'b0;
      end else if (!gen_row_end) begin
        gen_addr <= gen_addr + ADDR_W'({gen_beats, 6'd0});
        gen_left <= gen_left - STRIDE_W'(gen_beats);
      end else begin
        gen_header <= 1'b1;
        gen_row <= gen_row + 1'b1;
        gen_row_base <= gen_row_base + row_bytes;
        gen_addr <= gen_row_base + row_bytes;
        gen_left <= row_beats;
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
      rd.req_addr <= gen_req_addr;
      rd.req_beats_m1 <= 5'(gen_beats - 1'b1);
    end
    if (start) begin
      rd.req_job <= comb.start_job;
    end
  end

  // scratch belongs to its job, so the write tracker need not check these reads
  assign rd.req_valid  = rst_n && req_valid;
  assign rd.req_narrow = 1'b0;
  assign rd.req_check  = 1'b0;

  // addresses of requests in flight, for error reports
  logic [ADDR_W-1:0] req_addr_q[ADDR_SLOTS];
  logic [$clog2(ADDR_SLOTS)-1:0] req_wr;
  logic [$clog2(ADDR_SLOTS)-1:0] req_rd;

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
      req_addr_q[req_wr] <= gen_req_addr;
    end
  end

  // responses, the first beat of every row being its M* beat
  logic [UNIT_W-1:0] beat;
  logic [PART_CNT_W-1:0] part;
  logic [ROW_W-1:0] row;
  logic mstar_next;
  logic row_merged;
  logic flush;
  logic error_beat;
  logic record_beat;

  // A read error is offered until taken, even once the job has stopped, so that the
  // offer never falls without error_ready. The unit reports only a job's first error.
  assign error_beat = rd.rsp_valid && rd.rsp_err && phase == PH_MERGE;
  assign rd.rsp_ready = rst_n && phase == PH_MERGE && (!error_beat || comb.error_ready);
  assign consume = rd.rsp_valid && rd.rsp_ready;
  assign consume_last = consume && rd.rsp_last;
  assign record_beat = consume && !mstar_next;
  assign comb.error_valid = error_beat;
  assign comb.error_entry = entry;
  assign comb.error_addr = req_addr_q[req_rd];

  // a killed job drops its outstanding beats and then emits its remaining rows unmerged
  assign flush = killed && pending_beats == '0 && !rd.req_valid;
  assign row_merged = (record_beat && beat == UNIT_W'(UNIT_BEATS - 1) && part == count - 1'b1) ||
      (phase == PH_MERGE && flush);

  // M* of the row, an integer held exactly in fp64, so its low fraction bits are zero
  /* verilator lint_off UNUSEDSIGNAL */
  fp64_t mstar_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FP64_EXP_W-1:0] mstar_exp;
  logic [REF_MAX_W:0] mstar_abs;
  logic signed [REF_MAX_W-1:0] max_value;
  logic max_valid;

  assign mstar_word = rd.rsp_data[2*FP64_W+:FP64_W];
  assign mstar_exp  = mstar_word[62:52];

  always_comb begin
    if (mstar_exp < FP64_EXP_W'(FP64_BIAS)) begin
      mstar_abs = '0;
    end else if (mstar_exp > FP64_EXP_W'(FP64_BIAS + REF_MAX_W)) begin
      mstar_abs = '1;
    end else begin
      mstar_abs = {1'b1, mstar_word[51-:REF_MAX_W]} >> (FP64_EXP_W'(FP64_BIAS + REF_MAX_W) - mstar_exp);
    end
  end

  always_ff @(posedge clk) begin
    if (consume && mstar_next) begin
      max_value <= REF_MAX_W'(mstar_word[63] ? -$signed(
          {1'b0, mstar_abs}
      ) : $signed(
          {1'b0, mstar_abs}
      ));
      max_valid <= mstar_exp != '1;
    end
  end

  // header decode and skip rule
  logic c0_valid;
  logic c0_header;
  logic [GROUP_W-1:0] c0_group;
  logic [AXI_DATA_W-1:0] c0_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c0_valid <= 1'b0;
    end else begin
      c0_valid <= record_beat && !killed;
    end
  end

  always_ff @(posedge clk) begin
    if (record_beat) begin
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
      mstar_next <= 1'b1;
    end else begin
      if (consume) begin
        mstar_next <= 1'b0;
      end
      if (record_beat) begin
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
        row <= row + 1'b1;
        beat <= '0;
        part <= '0;
        mstar_next <= 1'b1;
      end
    end
  end

  assign done = row_clear && row == last_row;

  // merged quarter to the divider
  assign out_valid = phase == PH_PRESENT;
  assign out_sum = merge_sum_set ? merge_sum : '0;
  assign out_meta = '{
          owner: entry_owner(entry),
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
