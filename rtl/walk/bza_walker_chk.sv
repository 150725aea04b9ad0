module bza_walker_chk
  import bza_pkg::*;
  import bza_walk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic part_valid,
    input logic part_ready,
    input logic block_valid,
    input logic block_ready,
    input block_t block,
    input logic scale_valid,
    input logic table_req_valid,
    input logic table_req_ready,
    input logic [ADDR_W-1:0] table_req_addr,
    input logic scale_req_valid,
    input logic scale_req_ready,
    input logic [ADDR_W-1:0] scale_req_addr,
    input logic err_valid,
    input logic err_ready,
    input status_e err_status,
    input logic [ADDR_W-1:0] err_addr,
    input logic retire_valid,

    input logic grant_valid,
    input logic [JOB_W-1:0] grant_job,
    input logic [WSLOT_W-1:0] grant_slot,
    input logic [WALK_SLOTS-1:0] slot_granted,
    input logic [JOB_W-1:0] slot_job[WALK_SLOTS],
    input logic [WALK_SLOTS-1:0] slot_killed,
    input logic [WSLOT_W-1:0] record_slot,
    input logic pair_send,
    input logic [WSLOT_W-1:0] pair_slot,
    input logic retire_now,
    input logic [WSLOT_W-1:0] retire_slot,
    input logic xlate_active,
    input logic xlate_stop,
    input logic xlate_space,
    input logic xlate_kill,
    input logic [WSLOT_W-1:0] xlate_slot,

    input logic [WALK_SLOTS-1:0] slot_busy,
    input logic [WALK_SLOTS-1:0] slot_closed,
    input logic [WALK_SLOTS-1:0] closed_set,
    input logic [WALK_SLOTS-1:0] slot_alloc,
    input logic [PEND_W:0] pend_used,
    input logic [PEND_W:0] pend_wr,
    input logic [PEND_W:0] pend_req,
    input logic [PEND_W:0] pend_rd,
    input logic [PEND_W:0] scale_tag_wr,
    input logic [PEND_W:0] scale_tag_rd,
    input logic [$clog2(TABLE_TAGS):0] table_tag_wr,
    input logic [$clog2(TABLE_TAGS):0] table_tag_rd,
    input logic [TABLE_OUT_W-1:0] table_out[WALK_SLOTS]
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // handshakes hold until taken
  assert property (block_valid && !block_ready |=> block_valid && $stable(block));
  assert property (table_req_valid && !table_req_ready |=> table_req_valid && $stable(
      table_req_addr
  ));
  assert property (scale_req_valid && !scale_req_ready |=> scale_req_valid && $stable(
      scale_req_addr
  ));
  assert property (err_valid && !err_ready |=> err_valid && $stable(
      err_status
  ) && $stable(
      err_addr
  ));

  // read alignment
  assert property (table_req_valid |-> table_req_addr[5:0] == '0);
  assert property (scale_req_valid |-> scale_req_addr[2:0] == '0);

  // block records
  assert property (block_valid && block.fault |-> block.last);
  assert property (block_valid && !block.fault |-> block.tokens != '0 &&
                   (32'(block.offset) + 32'(block.tokens)) <= PAGE_TOKENS);
  assert property (block_valid && !block.fault && !block.bypass |-> block.k_addr[6:0] == '0 &&
                   block.v_addr == block.k_addr + ADDR_W'(PAGE_BYTES));
  assert property (block_valid && block.bypass |-> !block.fault &&
                   LEN_W'(block.pos) >= block.mask_base && block.k_addr == '0);
  assert property (block_valid && !block.fault |-> block.offset == block.pos[3:0]);

  // a scale pair never runs ahead of its taken record
  logic [PEND_W+1:0] scales_owed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scales_owed_q <= '0;
    end else begin
      scales_owed_q <= scales_owed_q +
          (PEND_W + 2)'(block_valid && block_ready && !block.fault && !block.bypass) -
          (PEND_W + 2)'(scale_valid);
    end
  end

  assert property (scale_valid |-> scales_owed_q != '0);

  // grants name the oldest ungranted slot, and only granted partitions send records
  a_grant_slot :
  assert property (grant_valid |-> slot_busy[grant_slot] && !slot_granted[grant_slot]
                   && slot_job[grant_slot] == grant_job);
  a_record_granted :
  assert property (block_valid |-> slot_granted[record_slot]);

  // a killed slot takes its kill entry without waiting for a table line
  a_kill_entry :
  assert property (xlate_active && !xlate_stop && slot_killed[xlate_slot] && xlate_space
                   |-> xlate_kill);

  // every taken memory record gets exactly one scale pair, killed partitions included
  logic [PEND_W+1:0] records_taken_q[WALK_SLOTS];
  logic [PEND_W+1:0] pairs_sent_q[WALK_SLOTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < WALK_SLOTS; s++) begin
        records_taken_q[s] <= '0;
        pairs_sent_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < WALK_SLOTS; s++) begin
        if (slot_alloc[s]) begin
          records_taken_q[s] <= '0;
          pairs_sent_q[s] <= '0;
        end else begin
          if (block_valid && block_ready && !block.fault && !block.bypass
              && record_slot == WSLOT_W'(s)) begin
            records_taken_q[s] <= records_taken_q[s] + 1'b1;
          end
          if (pair_send && pair_slot == WSLOT_W'(s)) begin
            pairs_sent_q[s] <= pairs_sent_q[s] + 1'b1;
          end
        end
      end
    end
  end

  a_pairs_per_partition :
  assert property (retire_now |-> records_taken_q[retire_slot] == pairs_sent_q[retire_slot]);

  // one closing record per partition
  for (genvar s = 0; s < WALK_SLOTS; s++) begin : g_slot
    assert property (closed_set[s] |-> slot_busy[s] && !slot_closed[s]);
    assert property (slot_alloc[s] |-> !slot_busy[s]);
    assert property (table_out[s] <= TABLE_OUT_W'(PREFETCH_AHEAD + 1));
  end
  assert property (part_valid && part_ready |-> $onehot(slot_alloc));
  assert property (retire_valid |-> $past(slot_busy) != '0);

  // pending buffer order and occupancy
  assert property (pend_used <= (PEND_W + 1)'(PEND_DEPTH));
  assert property ((pend_wr - pend_rd) <= (PEND_W + 1)'(PEND_DEPTH));
  assert property ((pend_req - pend_rd) <= (pend_wr - pend_rd));
  assert property ((scale_tag_wr - scale_tag_rd) <= (pend_req - pend_rd));
  assert property ((table_tag_wr - table_tag_rd) <= ($clog2(TABLE_TAGS) + 1)'(TABLE_TAGS));

endmodule

bind bza_walker bza_walker_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .part_valid     (part.valid),
    .part_ready     (part.ready),
    .block_valid    (blocks.valid),
    .block_ready    (blocks.ready),
    .block          (blocks.block),
    .scale_valid    (blocks.scale_valid),
    .table_req_valid(table_rd.req_valid),
    .table_req_ready(table_rd.req_ready),
    .table_req_addr (table_rd.req_addr),
    .scale_req_valid(scale_rd.req_valid),
    .scale_req_ready(scale_rd.req_ready),
    .scale_req_addr (scale_rd.req_addr),
    .err_valid      (err.valid),
    .err_ready      (err.ready),
    .err_status     (err.status),
    .err_addr       (err.addr),
    .retire_valid   (retire.valid),
    .grant_valid    (grant.valid),
    .grant_job      (grant.job),
    .grant_slot     (grant_slot),
    .slot_granted   (slot_granted),
    .slot_job       (slot_job),
    .slot_killed    (slot_killed),
    .record_slot    (u_out.record_slot_q),
    .pair_send      (u_out.retire_sent && !u_out.head.bypass),
    .pair_slot      (u_out.head_slot),
    .retire_now     (retire_now),
    .retire_slot    (retire_slot),
    .xlate_active   (u_xlate.active),
    .xlate_stop     (u_xlate.stop),
    .xlate_space    (u_xlate.space),
    .xlate_kill     (u_xlate.issue_kill),
    .xlate_slot     (u_xlate.slot),
    .slot_busy      (slot_busy),
    .slot_closed    (slot_closed),
    .closed_set     (closed_set),
    .slot_alloc     (slot_alloc),
    .pend_used      (u_xlate.pend_used),
    .pend_wr        (u_out.wr_ptr),
    .pend_req       (u_out.req_ptr),
    .pend_rd        (u_out.rd_ptr),
    .scale_tag_wr   (u_out.tag_wr),
    .scale_tag_rd   (u_out.tag_rd),
    .table_tag_wr   (u_prefetch.pending_wr),
    .table_tag_rd   (u_prefetch.pending_rd),
    .table_out      (table_out)
);
