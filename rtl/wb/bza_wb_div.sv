module bza_wb_div
  import bza_pkg::*;
  import bza_wb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic out_space,
    input logic lse_space,
    output logic enable,
    input logic in_valid,
    input quarter_t in_meta,
    input fp64_t in_sum,
    input fp64_t in_acc[LANES_PER_BEAT],
    output logic beat_valid,
    output logic [AXI_DATA_W-1:0] beat_data,
    output logic [BEAT_ADDR_W-1:0] beat_addr,
    output logic [OWNER_W-1:0] beat_owner,
    output logic beat_last,
    output logic lse_push,
    output lse_entry_t lse_entry
);

  localparam int unsigned STAGES = 7;
  localparam int unsigned MANT_W = FP64_FRAC_W + 1;

  assign enable = out_space && lse_space;

  // input register and quarter tags
  logic [STAGES-1:0] valid;
  quarter_t meta[STAGES];
  // the sum is positive, its sign bit is not read
  /* verilator lint_off UNUSEDSIGNAL */
  fp64_t s0_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  fp64_t s0_acc[LANES_PER_BEAT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else if (enable) begin
      valid <= {valid[STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      meta[0] <= in_meta;
      for (int stage = 1; stage < STAGES; stage++) begin
        meta[stage] <= meta[stage-1];
      end
      s0_sum <= in_sum;
      s0_acc <= in_acc;
    end
  end

  // table lookup
  logic [MANT_W-1:0] sum_sig;
  logic [31:0] table_recip;
  logic [49:0] table_log;

  assign sum_sig = {1'b1, s0_sum[51:0]};

  bza_wb_lse_table u_table (
      .index(s0_sum[51:44]),
      .recip(table_recip),
      .log  (table_log)
  );

  logic [MANT_W-1:0] r1_sig;
  logic [31:0] r1_recip;
  logic [49:0] r1_log;
  logic signed [REF_MAX_W:0] r1_exp;

  always_ff @(posedge clk) begin
    if (enable) begin
      r1_sig <= sum_sig;
      r1_recip <= table_recip;
      r1_log <= table_log;
      r1_exp <= (REF_MAX_W + 1)'(meta[0].ref_max) + $signed(
          {7'd0, s0_sum[62:52]}
      ) - (REF_MAX_W + 1)'(FP64_BIAS);
    end
  end

  // one Newton step on the truncated reciprocal
  logic [39:0] seed_product;
  logic [19:0] correction;

  assign seed_product = r1_sig[MANT_W-1-:20] * r1_recip[31:12];
  assign correction   = 20'(21'h10_0000 - 21'(seed_product[39:20]) - 21'(seed_product[19:0] != '0));

  logic [MANT_W-1:0] r2_sig;
  logic [19:0] r2_recip;
  logic [19:0] r2_correction;
  logic [68:0] r2_product_low;
  logic [68:0] r2_product_high;
  logic [49:0] r2_log;
  logic signed [REF_MAX_W:0] r2_exp;

  always_ff @(posedge clk) begin
    if (enable) begin
      r2_sig <= r1_sig;
      r2_recip <= r1_recip[31:12];
      r2_correction <= correction;
      r2_product_low <= r1_sig * r1_recip[15:0];
      r2_product_high <= r1_sig * r1_recip[31:16];
      r2_log <= r1_log;
      r2_exp <= r1_exp;
    end
  end

  // the refined reciprocal keeps its top 21 bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [39:0] refined;
  // the log-sum-exp takes the product shifted right by 34
  logic [84:0] product;
  /* verilator lint_on UNUSEDSIGNAL */

  assign refined = r2_recip * r2_correction;
  assign product = 85'(r2_product_low) + (85'(r2_product_high) << 16);

  logic [MANT_W-1:0] r3_sig;
  logic [20:0] r3_recip;
  logic [50:0] r3_product;
  logic [49:0] r3_log;
  logic signed [REF_MAX_W:0] r3_exp;

  always_ff @(posedge clk) begin
    if (enable) begin
      r3_sig <= r2_sig;
      r3_recip <= refined[39:19];
      r3_product <= product[84:34];
      r3_log <= r2_log;
      r3_exp <= r2_exp;
    end
  end

  logic [MANT_W-1:0] r4_sig;
  logic [MANT_W-1:0] r5_sig;

  always_ff @(posedge clk) begin
    if (enable) begin
      r4_sig <= r3_sig;
      r5_sig <= r4_sig;
    end
  end

  // lanes
  logic [LANES_PER_BEAT-1:0][BF16_W-1:0] lane_out;

  for (genvar lane = 0; lane < LANES_PER_BEAT; lane++) begin : g_lane
    bza_wb_div_lane u_lane (
        .clk(clk),
        .enable(enable),
        .in_acc(s0_acc[lane]),
        .in_sum_sig(sum_sig),
        .in_sum_exp(s0_sum[62:52]),
        .recip(r3_recip),
        .late_sum_sig(r5_sig),
        .out_bf16(lane_out[lane])
    );
  end

  assign beat_valid = enable && valid[STAGES-1];
  assign beat_data = lane_out;
  assign beat_addr = meta[STAGES-1].out_ptr[ADDR_W-1:6] +
      BEAT_ADDR_W'({meta[STAGES-1].row, meta[STAGES-1].quarter});
  assign beat_owner = meta[STAGES-1].owner;
  assign beat_last = meta[STAGES-1].quarter == QUARTER_W'(QUARTERS - 1);

  // log-sum-exp, one per row
  logic lse_valid;
  // the quarter and maximum tags are not needed after the log-sum-exp
  /* verilator lint_off UNUSEDSIGNAL */
  quarter_t lse_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FP32_W-1:0] lse_word;

  bza_wb_lse u_lse (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .in_valid(valid[3] && meta[3].quarter == '0),
      .in_meta(meta[3]),
      .in_product(r3_product),
      .in_log(r3_log),
      .in_exp_sum(r3_exp),
      .out_valid(lse_valid),
      .out_meta(lse_meta),
      .out_word(lse_word)
  );

  // Collect a job's words in one set for the drain path and one for each combine entry,
  // because the combiner alternates between its entries at row boundaries.
  localparam int unsigned SETS = 1 + COMB_ENTRIES;
  localparam int unsigned SET_W = $clog2(SETS);

  logic [MAX_ROWS-1:0][FP32_W-1:0] collected[SETS];
  logic [MAX_ROWS-1:0][FP32_W-1:0] merged;
  logic [SET_W-1:0] set;

  assign set = lse_meta.combined ?
      SET_W'(1) + SET_W'(COMB_ENTRY_W'(lse_meta.owner - OWNER_W'(SLOTS))) : '0;

  always_comb begin
    merged = collected[set];
    merged[lse_meta.row] = lse_word;
  end

  always_ff @(posedge clk) begin
    if (enable && lse_valid) begin
      collected[set] <= merged;
    end
  end

  assign lse_push = enable && lse_valid && lse_meta.last_row;
  assign lse_entry = '{
          words: merged,
          out_ptr: lse_meta.out_ptr,
          qtok: lse_meta.qtok,
          owner: lse_meta.owner
      };

endmodule
