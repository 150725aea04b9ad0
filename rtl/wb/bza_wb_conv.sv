module bza_wb_conv
  import bza_pkg::*;
  import bza_wb_pkg::*;
#(
    parameter int unsigned ROWS = MAX_ROWS,
    localparam int unsigned DRAIN_ROW_W = $clog2(ROWS)
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic start_scratch,
    input logic start_first,
    input quarter_t start_meta,
    input logic [BEAT_ADDR_W-1:0] start_base,
    input logic [STRIDE_W-1:0] start_stride,
    output logic busy,
    output logic done,
    output logic [DRAIN_ROW_W-1:0] rd_row,
    output logic [QUARTER_W-1:0] rd_quarter,
    output logic rd_enable,
    input acc_t rd_acc[LANES_PER_BEAT],
    input row_state_t rd_state,
    output logic max_valid,
    output logic max_first,
    output logic [ROW_W-1:0] max_row,
    output logic max_empty,
    output logic signed [REF_MAX_W-1:0] max_value,
    output logic out_valid,
    output logic out_scratch,
    output quarter_t out_meta,
    output logic [BEAT_ADDR_W-1:0] out_base,
    output fp64_t out_max,
    output fp64_t out_sum,
    output fp64_t out_acc[LANES_PER_BEAT],
    input logic out_take
);

  typedef struct packed {
    logic scratch;
    logic first;
    logic last;
    quarter_t quarter;
    logic [BEAT_ADDR_W-1:0] base;
  } tag_t;

  logic advance;

  assign advance = !out_valid || out_take;

  // reader, with the scratch record of the row being read
  logic active;
  logic [ROW_W-1:0] row;
  logic [QUARTER_W-1:0] quarter;
  logic [BEAT_ADDR_W-1:0] row_base;
  logic [STRIDE_W-1:0] stride;
  tag_t part_tag;
  tag_t issue_tag;
  logic issue_last;

  assign issue_last = row == ROW_W'(GROUP_HEADS * part_tag.quarter.qtok - 1) && quarter == '1;

  always_comb begin
    issue_tag = part_tag;
    issue_tag.last = issue_last;
    issue_tag.base = row_base;
    issue_tag.quarter.row = row;
    issue_tag.quarter.quarter = quarter;
    issue_tag.quarter.last_row = row == ROW_W'(GROUP_HEADS * part_tag.quarter.qtok - 1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (start) begin
      active <= 1'b1;
    end else if (advance && active && issue_last) begin
      active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      row <= '0;
      quarter <= '0;
      row_base <= start_base;
      stride <= start_stride;
      part_tag <= '{
          scratch: start_scratch,
          first: start_first,
          last: 1'b0,
          quarter: start_meta,
          base: start_base
      };
    end else if (advance && active) begin
      quarter <= quarter + 1'b1;
      if (quarter == '1) begin
        row <= row + 1'b1;
        row_base <= row_base + BEAT_ADDR_W'(stride);
      end
    end
  end

  // The drain read is a two-stage pipeline that moves with advance, so held_* is
  // the read whose data is on rd_acc.
  logic sel_valid;
  tag_t sel_tag;
  logic held_valid;
  tag_t held_tag;

  assign rd_row = DRAIN_ROW_W'(row);
  assign rd_quarter = quarter;
  assign rd_enable = advance;

  always_ff @(posedge clk) begin
    if (advance) begin
      sel_tag  <= issue_tag;
      held_tag <= sel_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_valid  <= 1'b0;
      held_valid <= 1'b0;
    end else if (advance) begin
      sel_valid  <= active;
      held_valid <= sel_valid;
    end
  end

  assign busy = active || sel_valid || held_valid;
  assign done = advance && held_valid && held_tag.last;

  // running maxima of split jobs
  assign max_valid = advance && held_valid && held_tag.scratch && held_tag.quarter.quarter == '0;
  assign max_first = held_tag.first;
  assign max_row = held_tag.quarter.row;
  assign max_empty = rd_state.empty;
  assign max_value = rd_state.ref_max;

  // conversion to fp64
  logic [2:0] valid;
  tag_t tag[3];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else if (advance) begin
      valid <= {valid[1:0], held_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      tag[0] <= held_tag;
      tag[0].quarter.ref_max <= rd_state.ref_max;
      tag[1] <= tag[0];
      tag[2] <= tag[1];
    end
  end

  for (genvar lane = 0; lane < LANES_PER_BEAT; lane++) begin : g_lane
    bza_wb_tofp u_acc (
        .clk(clk),
        .enable(advance),
        .in_acc(rd_acc[lane]),
        .in_offset(rd_state.offset),
        .in_force_zero(rd_state.empty),
        .out_value(out_acc[lane])
    );
  end

  bza_wb_tofp u_sum (
      .clk(clk),
      .enable(advance),
      .in_acc(rd_state.sum),
      .in_offset(rd_state.offset),
      .in_force_zero(rd_state.empty),
      .out_value(out_sum)
  );

  // reference maximum, exact in fp64
  fp64_t max_fp;
  fp64_t max_delay[2];

  assign max_fp = ref_max_fp64(rd_state.ref_max, rd_state.empty);

  always_ff @(posedge clk) begin
    if (advance) begin
      max_delay[0] <= max_fp;
      max_delay[1] <= max_delay[0];
      out_max <= max_delay[1];
    end
  end

  assign out_valid = valid[2];
  assign out_scratch = tag[2].scratch;
  assign out_meta = tag[2].quarter;
  assign out_base = tag[2].base;

endmodule
