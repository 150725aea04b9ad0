module bza_walker
  import bza_pkg::*;
  import bza_walk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    bza_part_if.sink part,
    bza_grant_if.sink grant,
    bza_block_if.source blocks,
    bza_rd_if.requester table_rd,
    bza_rd_if.requester scale_rd,
    bza_retire_if.source retire,
    bza_err_if.source err,
    input logic [NUM_JOBS-1:0] job_kill
);

  // walker slots, filled, granted and retired in partition order
  logic [WALK_SLOTS-1:0] slot_busy;
  logic [WALK_SLOTS-1:0] slot_granted;
  logic [WALK_SLOTS-1:0] slot_ready;
  logic [WALK_SLOTS-1:0] slot_tdone;
  logic [WALK_SLOTS-1:0] slot_ended;
  logic [WALK_SLOTS-1:0] slot_closed;
  logic [WALK_SLOTS-1:0] slot_killed;
  logic [JOB_W-1:0] slot_job[WALK_SLOTS];
  logic [FSLOT_W-1:0] slot_part_fslot[WALK_SLOTS];
  logic [HEAD_W-1:0] slot_kv_head[WALK_SLOTS];
  logic [HEADS_M1_W-1:0] slot_heads_m1[WALK_SLOTS];
  logic [31:0] slot_pool_pages[WALK_SLOTS];
  logic [ADDR_W-1:0] slot_pool_base[WALK_SLOTS];
  logic [ADDR_W-1:0] slot_scale_base[WALK_SLOTS];
  logic [QTOK_W-1:0] slot_qtok[WALK_SLOTS];
  logic [POS_W-1:0] slot_first[WALK_SLOTS];
  logic [LEN_W-1:0] slot_mem_tokens[WALK_SLOTS];
  logic [LEN_W-1:0] slot_bypass_tokens[WALK_SLOTS];
  logic [LEN_W-1:0] slot_mask_base[WALK_SLOTS];
  logic [LINE_ADDR_W-1:0] slot_line_base[WALK_SLOTS];
  logic [LINE_CNT_W-1:0] slot_lines[WALK_SLOTS];
  logic [PEND_W:0] slot_pending[WALK_SLOTS];
  logic [TABLE_OUT_W-1:0] table_out[WALK_SLOTS];

  logic [WSLOT_W-1:0] intake_slot;
  logic [WSLOT_W-1:0] grant_slot;
  logic [WSLOT_W-1:0] retire_slot;
  logic accept;
  logic [WALK_SLOTS-1:0] slot_alloc;
  logic retire_now;
  logic [WALK_SLOTS-1:0] slot_free;

  logic [WALK_SLOTS-1:0] tdone_set;
  logic [WALK_SLOTS-1:0] ended_set;
  logic [WALK_SLOTS-1:0] closed_set;
  logic issue_valid;
  logic [WSLOT_W-1:0] issue_slot;
  logic pop_valid;
  logic [WSLOT_W-1:0] pop_slot;

  logic xlate_active;
  logic [WSLOT_W-1:0] xlate_slot;
  logic [LINE_CNT_W-1:0] xlate_k;
  logic [LINE_ADDR_W-1:0] lookup_line;
  logic lookup_hit;
  logic lookup_err;
  logic ram_rd_en;
  logic [TC_INDEX_W-1:0] ram_rd_index;
  logic [AXI_DATA_W-1:0] ram_rd_data;
  logic push_valid;
  pend_t push_entry;

  // partition fields and response marks that the walk has no use for; the grant's job is
  // checked against the slot in the bound checker
  logic unused_inputs;
  assign unused_inputs = ^{part.part.index, part.part.count, part.part.last, table_rd.rsp_last,
                           scale_rd.rsp_last, grant.job};

  // intake
  assign part.ready = !slot_busy[intake_slot];
  assign accept = part.valid && part.ready;

  always_comb begin
    slot_alloc = '0;
    slot_alloc[intake_slot] = accept;
    slot_free = '0;
    slot_free[retire_slot] = retire_now;
    for (int s = 0; s < WALK_SLOTS; s++) begin
      slot_killed[s] = slot_busy[s] && job_kill[slot_job[s]];
    end
  end

  // setup of the partition's table window, three cycles after intake. Positions from
  // L - n on are appended by the job and come from the bypass buffer, so the window covers
  // the positions before them only.
  logic take_valid;
  logic [WSLOT_W-1:0] take_slot;
  logic [LINE_ADDR_W-1:0] take_table_line;
  logic [POS_W-1:0] take_first;
  logic [LEN_W-1:0] take_tokens;
  logic [LEN_W-1:0] take_len;
  logic [QTOK_W-1:0] take_qtok;
  logic take_append;

  logic split_valid;
  logic [WSLOT_W-1:0] split_slot;
  logic [LINE_ADDR_W-1:0] split_table_line;
  logic [POS_W-1:0] split_first;
  logic [LEN_W-1:0] split_tokens;
  logic [LEN_W-1:0] split_mask_base;
  logic signed [LEN_W:0] split_distance;
  logic split_append;
  logic split_bypass;
  logic [LEN_W-1:0] split_mem_tokens;

  logic setup_valid;
  logic [WSLOT_W-1:0] setup_slot;
  logic [LINE_ADDR_W-1:0] setup_table_line;
  logic [POS_W-1:0] setup_first;
  logic [LEN_W-1:0] setup_tokens;
  logic [LEN_W-1:0] setup_mem_tokens;
  logic [TABLE_LINE_W-1:0] setup_first_line;
  logic [TABLE_LINE_W-1:0] setup_last_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_valid  <= 1'b0;
      split_valid <= 1'b0;
      setup_valid <= 1'b0;
    end else begin
      take_valid  <= accept;
      split_valid <= take_valid;
      setup_valid <= split_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      take_slot <= intake_slot;
      take_table_line <= part.part.job.table_ptr[ADDR_W-1-:LINE_ADDR_W];
      take_first <= part.part.first;
      take_tokens <= part.part.tokens;
      take_len <= part.part.job.len;
      take_qtok <= part.part.job.qtok;
      take_append <= part.part.job.append;
    end
  end

  // distance from the partition's first position to L - n
  always_ff @(posedge clk) begin
    if (take_valid) begin
      split_slot <= take_slot;
      split_table_line <= take_table_line;
      split_first <= take_first;
      split_tokens <= take_tokens;
      split_append <= take_append;
      split_mask_base <= take_len - LEN_W'(take_qtok);
      split_distance <= (LEN_W + 1)'(take_len) - (LEN_W + 1)'(take_qtok) - (LEN_W + 1)'(take_first);
    end
  end

  assign split_bypass = split_append && (split_distance < $signed({1'b0, split_tokens}));
  assign split_mem_tokens = !split_bypass ? split_tokens
      : (split_distance > 0) ? LEN_W'(split_distance) : '0;

  always_ff @(posedge clk) begin
    if (split_valid) begin
      setup_slot <= split_slot;
      setup_table_line <= split_table_line;
      setup_first <= split_first;
      setup_tokens <= split_tokens;
      setup_mem_tokens <= split_mem_tokens;
    end
  end

  assign setup_first_line = setup_first[POS_W-1-:TABLE_LINE_W];
  assign setup_last_line = TABLE_LINE_W'((LEN_W'(setup_first) + setup_mem_tokens - 1'b1) >>
                                          (POS_W - TABLE_LINE_W));

  // grants arrive in release order, so they name the slots in turn
  logic [WALK_SLOTS-1:0] slot_grant;

  always_comb begin
    slot_grant = '0;
    slot_grant[grant_slot] = grant.valid;
  end

  // slot state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      intake_slot <= '0;
      grant_slot <= '0;
      retire_slot <= '0;
      slot_busy <= '0;
      slot_granted <= '0;
      slot_ready <= '0;
      slot_tdone <= '0;
      slot_ended <= '0;
      slot_closed <= '0;
      for (int s = 0; s < WALK_SLOTS; s++) begin
        slot_pending[s] <= '0;
      end
    end else begin
      if (accept) begin
        intake_slot <= intake_slot + 1'b1;
      end
      if (grant.valid) begin
        grant_slot <= grant_slot + 1'b1;
      end
      if (retire_now) begin
        retire_slot <= retire_slot + 1'b1;
      end
      slot_busy <= (slot_busy | slot_alloc) & ~slot_free;
      slot_granted <= (slot_granted | slot_grant) & ~slot_alloc;
      slot_tdone <= (slot_tdone | tdone_set) & ~slot_alloc;
      slot_ended <= (slot_ended | ended_set) & ~slot_alloc;
      slot_closed <= (slot_closed | closed_set) & ~slot_alloc;
      for (int s = 0; s < WALK_SLOTS; s++) begin
        if (slot_free[s] || slot_alloc[s]) begin
          slot_ready[s] <= 1'b0;
        end else if (setup_valid && setup_slot == WSLOT_W'(s)) begin
          slot_ready[s] <= 1'b1;
        end
        slot_pending[s] <= slot_pending[s] +
            (PEND_W + 1)'(issue_valid && issue_slot == WSLOT_W'(s)) -
            (PEND_W + 1)'(pop_valid && pop_slot == WSLOT_W'(s));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < WALK_SLOTS; s++) begin
      if (slot_alloc[s]) begin
        slot_job[s] <= part.part.job.job;
        slot_part_fslot[s] <= part.part.fslot;
        slot_kv_head[s] <= part.part.job.kv_head;
        slot_heads_m1[s] <= {part.part.job.cfg.kv_heads, 1'b0} - 1'b1;
        slot_pool_pages[s] <= part.part.job.cfg.pool_pages;
        slot_pool_base[s] <= part.part.job.cfg.pool_base;
        slot_scale_base[s] <= part.part.job.cfg.scale_base;
        slot_qtok[s] <= part.part.job.qtok;
        slot_first[s] <= part.part.first;
      end
      if (split_valid && split_slot == WSLOT_W'(s)) begin
        slot_mask_base[s] <= split_mask_base;
      end
      if (setup_valid && setup_slot == WSLOT_W'(s)) begin
        slot_mem_tokens[s] <= setup_mem_tokens;
        slot_bypass_tokens[s] <= setup_tokens - setup_mem_tokens;
        slot_line_base[s] <= setup_table_line + LINE_ADDR_W'(setup_first_line);
        slot_lines[s] <= (setup_mem_tokens == '0) ? '0
            : LINE_CNT_W'(setup_last_line - setup_first_line) + 1'b1;
      end
    end
  end

  // retirement in partition order
  assign retire_now = slot_busy[retire_slot] && slot_ready[retire_slot] &&
      slot_tdone[retire_slot] && slot_closed[retire_slot] &&
      (slot_pending[retire_slot] == '0) && (table_out[retire_slot] == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire.valid <= 1'b0;
    end else begin
      retire.valid <= retire_now;
    end
  end

  always_ff @(posedge clk) begin
    if (retire_now) begin
      retire.job <= slot_job[retire_slot];
    end
  end

  bza_walk_prefetch u_prefetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_alloc     (slot_alloc),
      .slot_invalidate(slot_free),
      .slot_ready     (slot_ready),
      .slot_tdone     (slot_tdone),
      .slot_ended     (slot_ended),
      .slot_killed    (slot_killed),
      .slot_job       (slot_job),
      .slot_line_base (slot_line_base),
      .slot_lines     (slot_lines),
      .table_out      (table_out),
      .xlate_active   (xlate_active),
      .xlate_slot     (xlate_slot),
      .xlate_k        (xlate_k),
      .lookup_line    (lookup_line),
      .lookup_hit     (lookup_hit),
      .lookup_err     (lookup_err),
      .ram_rd_en      (ram_rd_en),
      .ram_rd_index   (ram_rd_index),
      .ram_rd_data    (ram_rd_data),
      .table_rd       (table_rd)
  );

  bza_walk_xlate u_xlate (
      .clk               (clk),
      .rst_n             (rst_n),
      .slot_ready        (slot_ready),
      .slot_tdone        (slot_tdone),
      .slot_ended        (slot_ended),
      .slot_killed       (slot_killed),
      .slot_first        (slot_first),
      .slot_mem_tokens   (slot_mem_tokens),
      .slot_bypass_tokens(slot_bypass_tokens),
      .slot_line_base    (slot_line_base),
      .slot_kv_head      (slot_kv_head),
      .slot_heads_m1     (slot_heads_m1),
      .slot_pool_pages   (slot_pool_pages),
      .slot_pool_base    (slot_pool_base),
      .slot_scale_base   (slot_scale_base),
      .tdone_set         (tdone_set),
      .xlate_active      (xlate_active),
      .xlate_slot        (xlate_slot),
      .xlate_k           (xlate_k),
      .lookup_line       (lookup_line),
      .lookup_hit        (lookup_hit),
      .lookup_err        (lookup_err),
      .ram_rd_en         (ram_rd_en),
      .ram_rd_index      (ram_rd_index),
      .ram_rd_data       (ram_rd_data),
      .issue_valid       (issue_valid),
      .issue_slot        (issue_slot),
      .pop_valid         (pop_valid),
      .push_valid        (push_valid),
      .push_entry        (push_entry)
  );

  bza_walk_out u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .push_valid     (push_valid),
      .push_entry     (push_entry),
      .slot_busy      (slot_busy),
      .slot_granted   (slot_granted),
      .slot_ended     (slot_ended),
      .slot_closed    (slot_closed),
      .slot_killed    (slot_killed),
      .slot_job       (slot_job),
      .slot_part_fslot(slot_part_fslot),
      .slot_mask_base (slot_mask_base),
      .slot_qtok      (slot_qtok),
      .ended_set      (ended_set),
      .closed_set     (closed_set),
      .pop_valid      (pop_valid),
      .pop_slot       (pop_slot),
      .scale_rd       (scale_rd),
      .blocks         (blocks),
      .err            (err)
  );

endmodule
