module bza_walk_xlate
  import bza_pkg::*;
  import bza_walk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [WALK_SLOTS-1:0] slot_ready,
    input logic [WALK_SLOTS-1:0] slot_tdone,
    input logic [WALK_SLOTS-1:0] slot_ended,
    input logic [WALK_SLOTS-1:0] slot_killed,
    input logic [POS_W-1:0] slot_first[WALK_SLOTS],
    input logic [LEN_W-1:0] slot_mem_tokens[WALK_SLOTS],
    input logic [LEN_W-1:0] slot_bypass_tokens[WALK_SLOTS],
    input logic [LINE_ADDR_W-1:0] slot_line_base[WALK_SLOTS],
    input logic [HEAD_W-1:0] slot_kv_head[WALK_SLOTS],
    input logic [HEADS_M1_W-1:0] slot_heads_m1[WALK_SLOTS],
    input logic [31:0] slot_pool_pages[WALK_SLOTS],
    input logic [ADDR_W-1:0] slot_pool_base[WALK_SLOTS],
    input logic [ADDR_W-1:0] slot_scale_base[WALK_SLOTS],
    output logic [WALK_SLOTS-1:0] tdone_set,

    output logic xlate_active,
    output logic [WSLOT_W-1:0] xlate_slot,
    output logic [LINE_CNT_W-1:0] xlate_k,
    output logic [LINE_ADDR_W-1:0] lookup_line,
    input logic lookup_hit,
    input logic lookup_err,

    output logic ram_rd_en,
    output logic [TC_INDEX_W-1:0] ram_rd_index,
    input logic [AXI_DATA_W-1:0] ram_rd_data,

    output logic issue_valid,
    output logic [WSLOT_W-1:0] issue_slot,
    input logic pop_valid,
    output logic push_valid,
    output pend_t push_entry
);

  // walk position of the active slot
  logic active;
  logic [WSLOT_W-1:0] slot;
  logic [POS_W-1:0] pos;
  logic [LEN_W-1:0] left;
  logic in_bypass;
  logic [LEN_W-1:0] bypass_left;
  logic [LINE_ADDR_W-1:0] line;
  logic [LINE_CNT_W-1:0] line_k;
  logic [PEND_W:0] pend_used;

  logic [3:0] offset;
  logic [4:0] room;
  logic last_block;
  logic last_record;
  logic [4:0] block_tokens;
  logic [ENTRY_INDEX_W-1:0] entry_index;
  logic space;
  logic stop;
  logic start;
  logic issue_kill;
  logic issue_error;
  logic issue_block;
  logic issue_bypass;
  logic finish;

  assign offset = pos[3:0];
  assign room = 5'(PAGE_TOKENS) - {1'b0, offset};
  assign last_block = left <= LEN_W'(room);
  assign last_record = last_block && (in_bypass || bypass_left == '0);
  assign block_tokens = last_block ? left[4:0] : room;
  assign entry_index = pos[4+:ENTRY_INDEX_W];
  assign space = pend_used < (PEND_W + 1)'(PEND_DEPTH);

  // issue decision
  assign stop = slot_tdone[slot] || slot_ended[slot];
  assign start = !active && slot_ready[slot] && !slot_tdone[slot];
  assign issue_kill = active && !stop && slot_killed[slot] && space;
  assign issue_error = active && !stop && !slot_killed[slot] && !in_bypass && lookup_hit &&
      lookup_err && space;
  assign issue_block = active && !stop && !slot_killed[slot] && !in_bypass && lookup_hit &&
      !lookup_err && space;
  assign issue_bypass = active && !stop && !slot_killed[slot] && in_bypass && space;
  assign finish = active && (stop || issue_kill || issue_error ||
                             ((issue_block || issue_bypass) && last_record));

  assign issue_valid = issue_kill || issue_error || issue_block || issue_bypass;
  assign issue_slot = slot;
  assign xlate_active = active;
  assign xlate_slot = slot;
  assign xlate_k = line_k;
  assign lookup_line = line;
  assign ram_rd_en = issue_block;
  assign ram_rd_index = {slot, line_k[RING_W-1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      slot <= '0;
      pend_used <= '0;
    end else begin
      pend_used <= pend_used + (PEND_W + 1)'(issue_valid) - (PEND_W + 1)'(pop_valid);
      if (start) begin
        active <= 1'b1;
      end else if (finish) begin
        active <= 1'b0;
        slot   <= slot + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      pos <= slot_first[slot];
      line <= slot_line_base[slot];
      line_k <= '0;
      if (slot_mem_tokens[slot] == '0) begin
        in_bypass <= 1'b1;
        left <= slot_bypass_tokens[slot];
        bypass_left <= '0;
      end else begin
        in_bypass <= 1'b0;
        left <= slot_mem_tokens[slot];
        bypass_left <= slot_bypass_tokens[slot];
      end
    end else if (issue_block || issue_bypass) begin
      pos <= pos + POS_W'(block_tokens);
      if (last_block && !in_bypass) begin
        in_bypass <= 1'b1;
        left <= bypass_left;
        bypass_left <= '0;
      end else begin
        left <= left - LEN_W'(block_tokens);
      end
      if (issue_block && &entry_index) begin
        line   <= line + 1'b1;
        line_k <= line_k + 1'b1;
      end
    end
  end

  // select stage
  logic s1_valid;
  logic s1_bypass;
  walk_status_e s1_status;
  logic [WSLOT_W-1:0] s1_slot;
  logic s1_last;
  logic [POS_W-1:0] s1_pos;
  logic [3:0] s1_offset;
  logic [4:0] s1_tokens;
  logic [ADDR_W-1:0] s1_meta;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= issue_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      s1_slot   <= slot;
      s1_pos    <= pos;
      s1_offset <= offset;
      s1_tokens <= block_tokens;
      s1_bypass <= issue_bypass;
      if (issue_kill) begin
        s1_status <= WS_KILL;
        s1_last   <= 1'b1;
        s1_meta   <= '0;
      end else if (issue_error) begin
        s1_status <= WS_READ;
        s1_last   <= 1'b1;
        s1_meta   <= {line, 6'b0};
      end else begin
        s1_status <= WS_OK;
        s1_last   <= last_record;
        s1_meta   <= {line, entry_index, 2'b0};
      end
    end
  end

  // check stage
  logic s2_valid;
  logic s2_bypass;
  walk_status_e s2_status;
  logic [WSLOT_W-1:0] s2_slot;
  logic s2_last;
  logic [POS_W-1:0] s2_pos;
  logic [3:0] s2_offset;
  logic [4:0] s2_tokens;
  logic [ADDR_W-1:0] s2_meta;
  logic [ENTRY_W-1:0] s2_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_bypass <= s1_bypass;
      s2_status <= s1_status;
      s2_slot   <= s1_slot;
      s2_last   <= s1_last;
      s2_pos    <= s1_pos;
      s2_offset <= s1_offset;
      s2_tokens <= s1_tokens;
      s2_meta   <= s1_meta;
      s2_entry  <= ram_rd_data[s1_meta[2+:ENTRY_INDEX_W]*ENTRY_W+:ENTRY_W];
    end
  end

  logic [ENTRY_W:0] s2_top_page;
  logic s2_bad;

  assign s2_top_page = {1'b0, s2_entry} + (ENTRY_W + 1)'(slot_heads_m1[s2_slot]);
  assign s2_bad = !s2_bypass && (s2_entry[BT_ENTRY_INVALID_BIT] || s2_entry[0] ||
                                 (s2_top_page >= {1'b0, slot_pool_pages[s2_slot]}));

  // address stage
  logic s3_valid;
  logic s3_bypass;
  walk_status_e s3_status;
  logic [WSLOT_W-1:0] s3_slot;
  logic s3_last;
  logic [POS_W-1:0] s3_pos;
  logic [3:0] s3_offset;
  logic [4:0] s3_tokens;
  logic [ADDR_W-1:0] s3_meta;
  logic [PAGE_W-1:0] s3_page;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_bypass <= s2_bypass;
      s3_status <= (s2_status == WS_OK && s2_bad) ? WS_TABLE : s2_status;
      s3_slot   <= s2_slot;
      s3_last   <= s2_last || (s2_status == WS_OK && s2_bad);
      s3_pos    <= s2_pos;
      s3_offset <= s2_offset;
      s3_tokens <= s2_tokens;
      s3_meta   <= s2_meta;
      s3_page   <= s2_entry + PAGE_W'({slot_kv_head[s2_slot], 1'b0});
    end
  end

  assign push_valid = s3_valid;
  assign push_entry.slot = s3_slot;
  assign push_entry.status = s3_status;
  assign push_entry.bypass = s3_bypass;
  assign push_entry.last = s3_last;
  assign push_entry.pos = s3_pos;
  assign push_entry.offset = s3_offset;
  assign push_entry.tokens = s3_tokens;
  assign push_entry.k_addr = slot_pool_base[s3_slot] + ADDR_W'({s3_page, s3_offset, 7'b0});
  assign push_entry.meta_addr = (s3_status == WS_OK) ?
      slot_scale_base[s3_slot] + ADDR_W'({s3_page, 2'b0}) : s3_meta;

  // a table fault ends the walk of its partition
  always_comb begin
    tdone_set = '0;
    if (finish) begin
      tdone_set[slot] = 1'b1;
    end
    if (s3_valid && s3_status == WS_TABLE) begin
      tdone_set[s3_slot] = 1'b1;
    end
  end

endmodule
