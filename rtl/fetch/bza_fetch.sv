module bza_fetch
  import bza_pkg::*;
  import bza_fetch_pkg::*;
(
    input logic clk,
    input logic rst_n,
    bza_block_if.sink blocks,
    bza_rd_if.hub meta[NUM_META_REQ],
    bza_comb_rd_if.fetch comb[NUM_PORTS],
    bza_axi_rd_if.manager port[NUM_PORTS],
    bza_kv_if.source kv,
    input logic query_commit,
    input logic drain_free,
    bza_retire_if.source retire,
    bza_err_if.source err,
    input logic [NUM_JOBS-1:0] job_kill,
    input logic [NUM_JOBS-1:0] job_dep,
    output logic [NUM_PORTS-1:0] kv_beat,
    bza_track_if.client track[NUM_READ_CHECKS],
    bza_bypass_if.merge bypass
);

  // port side
  logic [NUM_PORTS-1:0] kv_ar_valid;
  logic [NUM_PORTS-1:0] kv_ar_ready;
  ar_req_t kv_ar[NUM_PORTS];
  logic [NUM_PORTS-1:0] meta_ar_valid;
  logic [NUM_PORTS-1:0] meta_ar_ready;
  ar_req_t meta_ar[NUM_PORTS];
  logic [NUM_PORTS-1:0] meta_beat_valid;
  logic [NUM_PORTS-1:0] comb_beat_valid;
  r_beat_t beat[NUM_PORTS];

  // scratch reads of the combiner
  logic [NUM_PORTS-1:0] comb_ar_valid;
  logic [NUM_PORTS-1:0] comb_ar_ready;
  ar_req_t comb_ar[NUM_PORTS];
  logic [NUM_PORTS-1:0] comb_burst_end;

  // reorder buffers
  logic [NUM_PORTS-1:0] can_alloc;
  logic [KV_SLOT_W-1:0] alloc_slot[NUM_PORTS];
  logic [NUM_PORTS-1:0] alloc;
  logic [NUM_PORTS-1:0] drop_valid;
  logic [KV_SLOT_W-1:0] drop_slot[NUM_PORTS];
  logic [NUM_PORTS-1:0] done_valid;
  logic [KV_SLOT_W-1:0] done_slot[NUM_PORTS];
  logic [NUM_PORTS-1:0] err_valid;
  logic [KV_SLOT_W-1:0] err_slot[NUM_PORTS];
  logic [BEAT_COUNT_W-1:0] beats[NUM_PORTS][REORDER_SLOTS];
  logic [NUM_PORTS-1:0] release_valid;
  logic [KV_SLOT_W-1:0] release_slot;
  logic [REORDER_SLOTS-1:0] busy[NUM_PORTS];
  logic [NUM_PORTS-1:0] slot_idle;
  logic [NUM_PORTS-1:0] rd_en;
  logic [BANK_ADDR_W-1:0] rd_row[NUM_PORTS];
  logic [TOKEN_BITS-1:0] rd_data[NUM_PORTS];

  // issue to merge
  logic blk_valid;
  kv_block_t blk;
  logic blk_pop;
  logic [FETCH_SLOTS-1:0] poisoned;
  scale_t scale;
  logic part_end;
  logic [FSLOT_W-1:0] part_end_fslot;

  // metadata requesters
  logic [NUM_META_REQ-1:0] req_valid;
  logic [NUM_META_REQ-1:0] req_ready;
  logic [ADDR_W-1:0] req_addr[NUM_META_REQ];
  logic [BEAT_IDX_W-1:0] req_beats_m1[NUM_META_REQ];
  logic [NUM_META_REQ-1:0] req_narrow;
  logic [NUM_META_REQ-1:0] req_check;
  logic [JOB_W-1:0] req_job[NUM_META_REQ];
  logic [NUM_META_REQ-1:0] rsp_valid;
  logic [NUM_META_REQ-1:0] rsp_ready;
  logic [AXI_DATA_W-1:0] rsp_data[NUM_META_REQ];
  logic [NUM_META_REQ-1:0] rsp_last;
  logic [NUM_META_REQ-1:0] rsp_err;

  // tracker checks
  logic [NUM_META_REQ-1:0] check_valid;
  logic [JOB_W-1:0] check_job[NUM_META_REQ];
  logic [ADDR_W-1:0] check_first[NUM_META_REQ];
  logic [ADDR_W-1:0] check_last[NUM_META_REQ];
  logic [NUM_META_REQ-1:0] check_hold;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    bza_rdport u_rdport (
        .clk(clk),
        .rst_n(rst_n),
        .axi(port[p]),
        .kv_valid(kv_ar_valid[p]),
        .kv_ready(kv_ar_ready[p]),
        .kv_ar(kv_ar[p]),
        .meta_valid(meta_ar_valid[p]),
        .meta_ready(meta_ar_ready[p]),
        .meta_ar(meta_ar[p]),
        .kv_beat_valid(kv_beat[p]),
        .meta_beat_valid(meta_beat_valid[p]),
        .comb_beat_valid(comb_beat_valid[p]),
        .beat(beat[p])
    );

    assign comb_ar_valid[p] = comb[p].ar_valid;
    assign comb[p].ar_ready = comb_ar_ready[p];
    assign comb_ar[p] = '{
            id: comb[p].ar_id,
            addr: comb[p].ar_addr,
            len: comb[p].ar_len,
            size: SIZE_BEAT
        };
    assign comb_burst_end[p] = comb_beat_valid[p] && beat[p].last;
    assign comb[p].beat_valid = comb_beat_valid[p];
    assign comb[p].beat_id = beat[p].id;
    assign comb[p].beat_data = beat[p].data;
    assign comb[p].beat_err = beat[p].err;
    assign comb[p].beat_last = beat[p].last;

    bza_reorder u_reorder (
        .clk(clk),
        .rst_n(rst_n),
        .alloc(alloc[p]),
        .can_alloc(can_alloc[p]),
        .alloc_slot(alloc_slot[p]),
        .release_valid(release_valid[p]),
        .release_slot(release_slot),
        .busy(busy[p]),
        .idle(slot_idle[p]),
        .drop_valid(drop_valid[p]),
        .drop_slot(drop_slot[p]),
        .beat_valid(kv_beat[p]),
        .beat(beat[p]),
        .done_valid(done_valid[p]),
        .done_slot(done_slot[p]),
        .err_valid(err_valid[p]),
        .err_slot(err_slot[p]),
        .beats(beats[p]),
        .rd_en(rd_en[p]),
        .rd_row(rd_row[p]),
        .rd_data(rd_data[p])
    );
  end

  assign scale.k_scale = blocks.k_scale;
  assign scale.v_scale = blocks.v_scale;
  assign scale.bad = blocks.scale_bad;

  bza_kv_issue u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .blocks(blocks),
      .job_kill(job_kill),
      .can_alloc(can_alloc),
      .slot_idle(slot_idle),
      .alloc_slot(alloc_slot),
      .alloc(alloc),
      .drop_valid(drop_valid),
      .drop_slot(drop_slot),
      .done_valid(done_valid),
      .done_slot(done_slot),
      .err_valid(err_valid),
      .err_slot(err_slot),
      .ar_valid(kv_ar_valid),
      .ar_ready(kv_ar_ready),
      .ar(kv_ar),
      .track_valid(track[TRACK_CHECK_KV].valid),
      .track_job(track[TRACK_CHECK_KV].job),
      .track_first(track[TRACK_CHECK_KV].first),
      .track_last(track[TRACK_CHECK_KV].last),
      .track_hold(track[TRACK_CHECK_KV].hold),
      .blk_valid(blk_valid),
      .blk(blk),
      .blk_pop(blk_pop),
      .poisoned(poisoned),
      .part_end(part_end),
      .part_end_fslot(part_end_fslot),
      .retire(retire),
      .err(err)
  );

  bza_kv_merge u_merge (
      .clk(clk),
      .rst_n(rst_n),
      .blk_valid(blk_valid),
      .blk(blk),
      .blk_pop(blk_pop),
      .poisoned(poisoned),
      .scale_valid(blocks.scale_valid),
      .scale(scale),
      .beats(beats),
      .release_valid(release_valid),
      .release_slot(release_slot),
      .busy(busy),
      .rd_en(rd_en),
      .rd_row(rd_row),
      .rd_data(rd_data),
      .query_commit(query_commit),
      .drain_free(drain_free),
      .part_end(part_end),
      .part_end_fslot(part_end_fslot),
      .bypass(bypass),
      .kv(kv)
  );

  // metadata requesters, flattened for the hub
  for (genvar r = 0; r < NUM_META_REQ; r++) begin : g_meta
    assign req_valid[r] = meta[r].req_valid;
    assign meta[r].req_ready = req_ready[r];
    assign req_addr[r] = meta[r].req_addr;
    assign req_beats_m1[r] = meta[r].req_beats_m1;
    assign req_narrow[r] = meta[r].req_narrow;
    assign req_check[r] = meta[r].req_check;
    assign req_job[r] = meta[r].req_job;
    assign meta[r].rsp_valid = rsp_valid[r];
    assign rsp_ready[r] = meta[r].rsp_ready;
    assign meta[r].rsp_data = rsp_data[r];
    assign meta[r].rsp_last = rsp_last[r];
    assign meta[r].rsp_err = rsp_err[r];
    assign track[r].valid = check_valid[r];
    assign track[r].job = check_job[r];
    assign track[r].first = check_first[r];
    assign track[r].last = check_last[r];
    assign check_hold[r] = track[r].hold;
  end

  bza_meta_hub u_hub (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_addr(req_addr),
      .req_beats_m1(req_beats_m1),
      .req_narrow(req_narrow),
      .req_check(req_check),
      .req_job(req_job),
      .check_valid(check_valid),
      .check_job(check_job),
      .check_first(check_first),
      .check_last(check_last),
      .hold(check_hold),
      .job_kill(job_kill),
      .job_dep(job_dep),
      .rsp_valid(rsp_valid),
      .rsp_ready(rsp_ready),
      .rsp_data(rsp_data),
      .rsp_last(rsp_last),
      .rsp_err(rsp_err),
      .ar_valid(meta_ar_valid),
      .ar_ready(meta_ar_ready),
      .ar(meta_ar),
      .beat_valid(meta_beat_valid),
      .beat(beat),
      .comb_ar_valid(comb_ar_valid),
      .comb_ar_ready(comb_ar_ready),
      .comb_ar(comb_ar),
      .comb_burst_end(comb_burst_end)
  );

endmodule
