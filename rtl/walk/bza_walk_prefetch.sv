module bza_walk_prefetch
  import bza_pkg::*;
  import bza_walk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [WALK_SLOTS-1:0] slot_alloc,
    input logic [WALK_SLOTS-1:0] slot_invalidate,
    input logic [WALK_SLOTS-1:0] slot_ready,
    input logic [WALK_SLOTS-1:0] slot_tdone,
    input logic [WALK_SLOTS-1:0] slot_ended,
    input logic [WALK_SLOTS-1:0] slot_killed,
    input logic [JOB_W-1:0] slot_job[WALK_SLOTS],
    input logic [LINE_ADDR_W-1:0] slot_line_base[WALK_SLOTS],
    input logic [LINE_CNT_W-1:0] slot_lines[WALK_SLOTS],
    output logic [TABLE_OUT_W-1:0] table_out[WALK_SLOTS],

    input logic xlate_active,
    input logic [WSLOT_W-1:0] xlate_slot,
    input logic [LINE_CNT_W-1:0] xlate_k,
    input logic [LINE_ADDR_W-1:0] lookup_line,
    output logic lookup_hit,
    output logic lookup_err,

    input logic ram_rd_en,
    input logic [TC_INDEX_W-1:0] ram_rd_index,
    output logic [AXI_DATA_W-1:0] ram_rd_data,

    bza_rd_if.requester table_rd
);

  localparam int unsigned TAG_PTR_W = $clog2(TABLE_TAGS) + 1;

  // line tags
  logic [TC_LINES-1:0] tag_valid;
  logic [TC_LINES-1:0] tag_filled;
  logic [TC_LINES-1:0] tag_err;
  logic [JOB_W-1:0] tag_job[TC_LINES];
  logic [LINE_ADDR_W-1:0] tag_line[TC_LINES];

  // per-slot fill position, in lines from the partition's first line
  logic [LINE_CNT_W-1:0] fill_k[WALK_SLOTS];

  // outstanding table reads, answered in request order
  logic [TC_INDEX_W-1:0] pending_index[TABLE_TAGS];
  logic [TAG_PTR_W-1:0] pending_wr;
  logic [TAG_PTR_W-1:0] pending_rd;

  logic [TAG_PTR_W-1:0] tags_out;
  logic tag_free;
  logic tag_spare;
  logic [WALK_SLOTS-1:0] want;
  logic pick_valid;
  logic [WSLOT_W-1:0] pick;
  logic [LINE_ADDR_W-1:0] request_line;
  logic request_free;
  logic request_load;
  logic [TC_INDEX_W-1:0] request_index;
  logic [TC_INDEX_W-1:0] response_index;
  logic response_take;
  logic [TC_INDEX_W-1:0] lookup_index;

  // lookup for the translate stage
  assign lookup_index = {xlate_slot, xlate_k[RING_W-1:0]};
  assign lookup_hit = tag_valid[lookup_index] && tag_filled[lookup_index] &&
      (tag_job[lookup_index] == slot_job[xlate_slot]) && (tag_line[lookup_index] == lookup_line);
  assign lookup_err = tag_err[lookup_index];

  // The slot being translated may use every tag. The others leave enough for its line in use
  // and the lines ahead of it, so that reads for later partitions never stall it.
  assign tags_out = pending_wr - pending_rd;
  assign tag_free = tags_out < TAG_PTR_W'(TABLE_TAGS);
  assign tag_spare = tags_out < TAG_PTR_W'(TABLE_TAGS - PREFETCH_AHEAD - 1);

  // fill window and next line per slot
  logic [LINE_ADDR_W-1:0] next_line[WALK_SLOTS];

  always_comb begin
    for (int s = 0; s < WALK_SLOTS; s++) begin
      logic [LINE_CNT_W:0] window_end;
      next_line[s] = slot_line_base[s] + LINE_ADDR_W'(fill_k[s]);
      window_end = (xlate_active && xlate_slot == WSLOT_W'(s)) ?
          {1'b0, xlate_k} + (LINE_CNT_W + 1)'(PREFETCH_AHEAD) : (LINE_CNT_W + 1)'(PREFETCH_AHEAD);
      want[s] = slot_ready[s] && !slot_tdone[s] && !slot_ended[s] && !slot_killed[s] &&
          (fill_k[s] < slot_lines[s]) && ({1'b0, fill_k[s]} <= window_end) &&
          (xlate_slot == WSLOT_W'(s) ? tag_free : tag_spare);
    end
  end

  // the translate slot first, then the slots behind it in issue order
  always_comb begin
    pick = xlate_slot;
    for (int i = WALK_SLOTS - 1; i >= 0; i--) begin
      logic [WSLOT_W-1:0] s;
      s = xlate_slot + WSLOT_W'(i);
      if (want[s]) begin
        pick = s;
      end
    end
  end

  assign pick_valid = |want;

  assign request_free = !table_rd.req_valid || table_rd.req_ready;
  assign request_load = request_free && pick_valid;
  assign request_index = {pick, fill_k[pick][RING_W-1:0]};
  assign request_line = next_line[pick];

  // request register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_rd.req_valid <= 1'b0;
    end else if (request_free) begin
      table_rd.req_valid <= request_load;
    end
  end

  always_ff @(posedge clk) begin
    if (request_load) begin
      table_rd.req_addr <= {request_line, 6'b0};
      table_rd.req_job  <= slot_job[pick];
    end
  end

  assign table_rd.req_beats_m1 = '0;
  assign table_rd.req_narrow = 1'b0;
  assign table_rd.req_check = 1'b0;

  // responses
  assign table_rd.rsp_ready = 1'b1;
  assign response_take = table_rd.rsp_valid;
  assign response_index = pending_index[pending_rd[TAG_PTR_W-2:0]];

  always_ff @(posedge clk) begin
    if (request_load) begin
      pending_index[pending_wr[TAG_PTR_W-2:0]] <= request_index;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_wr <= '0;
      pending_rd <= '0;
    end else begin
      if (request_load) begin
        pending_wr <= pending_wr + 1'b1;
      end
      if (response_take) begin
        pending_rd <= pending_rd + 1'b1;
      end
    end
  end

  // fill counters and outstanding reads per slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < WALK_SLOTS; s++) begin
        fill_k[s] <= '0;
        table_out[s] <= '0;
      end
    end else begin
      for (int s = 0; s < WALK_SLOTS; s++) begin
        logic issued;
        logic answered;
        issued   = request_load && pick == WSLOT_W'(s);
        answered = response_take && response_index[TC_INDEX_W-1-:WSLOT_W] == WSLOT_W'(s);
        if (slot_alloc[s]) begin
          fill_k[s] <= '0;
        end else if (issued) begin
          fill_k[s] <= fill_k[s] + 1'b1;
        end
        table_out[s] <= table_out[s] + TABLE_OUT_W'(issued) - TABLE_OUT_W'(answered);
      end
    end
  end

  // tags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid  <= '0;
      tag_filled <= '0;
    end else begin
      for (int s = 0; s < WALK_SLOTS; s++) begin
        if (slot_invalidate[s]) begin
          tag_valid[s*SLOT_LINES+:SLOT_LINES] <= '0;
        end
      end
      if (request_load) begin
        tag_valid[request_index]  <= 1'b1;
        tag_filled[request_index] <= 1'b0;
      end
      if (response_take) begin
        tag_filled[response_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (request_load) begin
      tag_job[request_index]  <= slot_job[pick];
      tag_line[request_index] <= request_line;
    end
    if (response_take) begin
      tag_err[response_index] <= table_rd.rsp_err;
    end
  end

  bza_ram_1r1w #(
      .DEPTH(TC_LINES),
      .WIDTH(AXI_DATA_W)
  ) u_lines (
      .clk    (clk),
      .wr_en  (response_take),
      .wr_addr(response_index),
      .wr_data(table_rd.rsp_data),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_index),
      .rd_data(ram_rd_data)
  );

endmodule
