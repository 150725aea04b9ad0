module bza_wb_comb
  import bza_pkg::*;
  import bza_wb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    bza_comb_if.combiner comb,
    bza_comb_rd_if.combiner rd[NUM_PORTS],
    output logic out_valid,
    output quarter_t out_meta,
    output fp64_t out_sum,
    output fp64_t out_acc[LANES_PER_BEAT],
    input logic out_take
);

  // scratch reads are not checked against the tracker, so the job number is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [JOB_W-1:0] unused_job;
  assign unused_job = comb.start_job;
  /* verilator lint_on UNUSEDSIGNAL */

  // parameters of the entries taken
  logic [QTOK_W-1:0] entry_qtok[COMB_ENTRIES];
  logic [ADDR_W-1:0] entry_out[COMB_ENTRIES];
  logic start;
  logic [COMB_ENTRIES-1:0] error_clear;

  assign start = comb.start_valid && comb.start_ready;

  always_ff @(posedge clk) begin
    if (start) begin
      entry_qtok[comb.start_entry] <= comb.start_qtok;
      entry_out[comb.start_entry]  <= comb.start_out;
    end
  end

  always_comb begin
    error_clear = '0;
    if (start) begin
      error_clear[comb.start_entry] = 1'b1;
    end
  end

  function automatic logic [ROW_W-1:0] last_row_of(input logic [QTOK_W-1:0] qtok);
    return ROW_W'(GROUP_HEADS * qtok - 1);
  endfunction

  // read engine
  logic free_valid;
  logic [PORT_W-1:0] free_port;
  logic [COMB_REGION_W-1:0] free_region;
  logic [NUM_PORTS-1:0] ar_valid;
  logic [NUM_PORTS-1:0] ar_ready;
  logic [AXI_ID_W-1:0] ar_id[NUM_PORTS];
  logic [ADDR_W-1:0] ar_addr[NUM_PORTS];
  logic [AXI_LEN_W-1:0] ar_len[NUM_PORTS];
  logic order_space;
  logic order_push;
  comb_order_t order_item;

  bza_wb_comb_read u_read (
      .clk(clk),
      .rst_n(rst_n),
      .start_valid(comb.start_valid),
      .start_ready(comb.start_ready),
      .start_entry(comb.start_entry),
      .start_qtok(comb.start_qtok),
      .start_count(comb.start_count),
      .start_scratch(comb.start_scratch),
      .stop(comb.stop),
      .free_valid(free_valid),
      .free_port(free_port),
      .free_region(free_region),
      .ar_valid(ar_valid),
      .ar_ready(ar_ready),
      .ar_id(ar_id),
      .ar_addr(ar_addr),
      .ar_len(ar_len),
      .order_space(order_space),
      .order_push(order_push),
      .order_item(order_item)
  );

  // read ports
  logic [NUM_PORTS-1:0] port_ar_valid;
  logic [NUM_PORTS-1:0] beat_valid;
  logic [AXI_ID_W-1:0] beat_id[NUM_PORTS];
  logic [AXI_DATA_W-1:0] beat_data[NUM_PORTS];
  logic [NUM_PORTS-1:0] beat_err;
  // the buffer counts the beats of each burst, so the last flag is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_PORTS-1:0] beat_last;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign port_ar_valid[p] = rst_n && ar_valid[p];
    assign rd[p].ar_valid = port_ar_valid[p];
    assign ar_ready[p] = rd[p].ar_ready;
    assign rd[p].ar_id = ar_id[p];
    assign rd[p].ar_addr = ar_addr[p];
    assign rd[p].ar_len = ar_len[p];
    assign beat_valid[p] = rd[p].beat_valid;
    assign beat_id[p] = rd[p].beat_id;
    assign beat_data[p] = rd[p].beat_data;
    assign beat_err[p] = rd[p].beat_err;
    assign beat_last[p] = rd[p].beat_last;
  end

  // buffer and read-out in request order
  logic marker_valid;
  logic [COMB_ENTRY_W-1:0] marker_entry;
  logic marker_pop;
  logic row_done;
  logic row_wait;
  logic row_flush;
  logic [COMB_ENTRY_W-1:0] row_entry;
  logic reading;
  logic [1:0] merge_valid;
  logic [AXI_DATA_W-1:0] merge_data[2];
  logic merge_mstar;
  logic [RECORD_POS_W-1:0] merge_pos[2];
  logic merge_row_end;

  bza_wb_comb_buf u_buf (
      .clk(clk),
      .rst_n(rst_n),
      .beat_valid(beat_valid),
      .beat_id(beat_id),
      .beat_data(beat_data),
      .beat_err(beat_err),
      .order_space(order_space),
      .order_push(order_push),
      .order_item(order_item),
      .stop(comb.stop),
      .error_clear(error_clear),
      .free_valid(free_valid),
      .free_port(free_port),
      .free_region(free_region),
      .marker_valid(marker_valid),
      .marker_entry(marker_entry),
      .marker_pop(marker_pop),
      .row_done(row_done),
      .row_wait(row_wait),
      .row_flush(row_flush),
      .row_entry(row_entry),
      .reading(reading),
      .error_valid(comb.error_valid),
      .error_ready(comb.error_ready),
      .error_entry(comb.error_entry),
      .error_addr(comb.error_addr),
      .out_valid(merge_valid),
      .out_data(merge_data),
      .out_mstar(merge_mstar),
      .out_pos(merge_pos),
      .out_row_end(merge_row_end)
  );

  // merge and present registers
  logic merge_busy;
  logic row_ready;
  logic row_moved;
  logic row_clear;
  logic [QUARTER_W-1:0] quarter;
  logic signed [REF_MAX_W-1:0] present_max;

  bza_wb_comb_merge u_merge (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(merge_valid),
      .in_data(merge_data),
      .in_mstar(merge_mstar),
      .in_pos(merge_pos),
      .in_row_end(merge_row_end),
      .busy(merge_busy),
      .row_ready(row_ready),
      .row_move(row_moved),
      .row_clear(row_clear),
      .out_quarter(quarter),
      .out_sum(out_sum),
      .out_acc(out_acc),
      .out_max(present_max)
  );

  // Rows are presented as they are merged, each counted against its own entry. A row whose
  // last burst was discarded, and the rows that a stopped entry never read, are presented
  // with undefined data once the merge has drained, which also clears the merge registers.
  logic [ROW_W-1:0] shown[COMB_ENTRIES];
  logic [COMB_ENTRIES-1:0] all_shown;
  logic present_full;
  logic [COMB_ENTRY_W-1:0] present_entry;
  logic [ROW_W-1:0] out_row;
  logic drained;
  logic flush_wait;
  logic flush_marker;
  logic present_row;
  logic [COMB_ENTRY_W-1:0] row_owner;
  logic entry_end;

  assign drained = !reading && !merge_busy && !present_full;
  assign row_moved = row_ready && !present_full;
  assign flush_wait = row_wait && row_flush && drained;
  assign flush_marker = marker_valid && !all_shown[marker_entry] && !row_wait && drained;
  assign row_clear = flush_wait || flush_marker;
  assign present_row = row_moved || row_clear;
  assign row_owner = flush_marker ? marker_entry : row_entry;
  assign row_done = row_moved || flush_wait;
  assign entry_end = marker_valid && all_shown[marker_entry] && !present_full;
  assign marker_pop = entry_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      all_shown <= '0;
      present_full <= 1'b0;
      quarter <= '0;
      for (int e = 0; e < COMB_ENTRIES; e++) begin
        shown[e] <= '0;
      end
    end else begin
      for (int e = 0; e < COMB_ENTRIES; e++) begin
        if (start && comb.start_entry == COMB_ENTRY_W'(e)) begin
          shown[e] <= '0;
          all_shown[e] <= 1'b0;
        end else if (present_row && row_owner == COMB_ENTRY_W'(e)) begin
          shown[e] <= shown[e] + 1'b1;
          all_shown[e] <= shown[e] == last_row_of(entry_qtok[e]);
        end
      end
      if (present_row) begin
        present_full <= 1'b1;
      end else if (out_take && quarter == '1) begin
        present_full <= 1'b0;
      end
      if (out_take) begin
        quarter <= quarter + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (present_row) begin
      out_row <= shown[row_owner];
      present_entry <= row_owner;
    end
  end

  assign comb.end_valid = rst_n && entry_end;
  assign comb.end_entry = marker_entry;

  assign out_valid = rst_n && present_full;
  assign out_meta = '{
          owner: entry_owner(present_entry),
          combined: 1'b1,
          row: out_row,
          quarter: quarter,
          last_row: out_row == last_row_of(entry_qtok[present_entry]),
          qtok: entry_qtok[present_entry],
          out_ptr: entry_out[present_entry],
          ref_max: present_max
      };

endmodule
