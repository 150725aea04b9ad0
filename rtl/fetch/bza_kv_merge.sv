module bza_kv_merge
  import bza_pkg::*;
  import bza_fetch_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic blk_valid,
    input kv_block_t blk,
    output logic blk_pop,
    input logic [FETCH_SLOTS-1:0] poisoned,
    input logic scale_valid,
    input scale_t scale,
    input logic [BEAT_COUNT_W-1:0] beats[NUM_PORTS][REORDER_SLOTS],
    output logic [NUM_PORTS-1:0] release_valid,
    output logic [KV_SLOT_W-1:0] release_slot,
    output logic [REORDER_SLOTS-1:0] busy[NUM_PORTS],
    output logic [NUM_PORTS-1:0] rd_en,
    output logic [BANK_ADDR_W-1:0] rd_row[NUM_PORTS],
    input logic [TOKEN_BITS-1:0] rd_data[NUM_PORTS],
    input logic query_commit,
    input logic drain_free,
    output logic part_end,
    output logic [FSLOT_W-1:0] part_end_fslot,
    bza_bypass_if.merge bypass,
    bza_kv_if.source kv
);

  localparam int unsigned V_STAGES = V_PULL_LATENCY - 1;

  logic [TOKEN_IDX_W-1:0] token_q;
  logic started_q;
  logic killed_q;
  logic released_q;
  logic release_head;
  logic [REORDER_SLOTS-1:0] reading[PORT_PAIRS];
  logic bad_q;
  scale_t scale_head;
  logic scale_empty;
  logic scale_here;
  logic head_bad;
  logic scale_pop;
  logic [CREDIT_W-1:0] query_credit_q;
  logic [CREDIT_W-1:0] drain_credit_q;
  logic [PORT_W-1:0] k_port;
  logic [PORT_W-1:0] v_port;
  logic [BEAT_COUNT_W-1:0] need;
  logic [BEAT_COUNT_W-1:0] full;
  logic k_full;
  logic v_full;
  logic k_full_q;
  logic v_full_q;
  logic [APPEND_IDX_W-1:0] append_index;
  logic present;
  logic final_token;
  logic part_final;
  logic dead;
  logic query_ok;
  logic drain_ok;
  logic send;
  logic kill_send;
  logic discard;
  logic take_query;
  logic take_drain;
  token_t tok_next;

  pull_t pull_in;
  pull_t pull_head;
  logic pull_empty;
  logic pull_full;
  logic pull;
  logic [OWED_W-1:0] owed_q[PORT_PAIRS][REORDER_SLOTS];

  logic s1_valid_q;
  token_t s1_tok_q;
  logic [PAIR_W-1:0] s1_pair_q;
  logic s1_bypass_q;
  logic tok_valid_q;
  token_t tok_q;
  logic [TOKEN_BITS-1:0] k_data_q;
  logic [PAIR_W-1:0] v_pair_q;
  logic v_bypass_q;
  logic [TOKEN_BITS-1:0] v_stage_q[V_STAGES];
  logic part_end_q;
  logic [FSLOT_W-1:0] part_end_fslot_q;

  // head token
  assign k_port = {blk.pair, 1'b0};
  assign v_port = {blk.pair, 1'b1};
  assign need = {1'b0, token_q, 1'b0} + BEAT_COUNT_W'(2);
  // The slots of the head block may be taken again once its bursts are complete, which resets
  // their beat counts, so completion is kept here.
  assign full = BEAT_COUNT_W'({blk.tokens, 1'b0});
  assign k_full = k_full_q || beats[k_port][blk.slot] == full;
  assign v_full = v_full_q || beats[v_port][blk.slot] == full;
  assign present = blk.bypass ? bypass.k_ready
      : (k_full || beats[k_port][blk.slot] >= need) && (v_full || beats[v_port][blk.slot] >= need);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      k_full_q <= 1'b0;
      v_full_q <= 1'b0;
    end else if (blk_pop) begin
      k_full_q <= 1'b0;
      v_full_q <= 1'b0;
    end else if (blk_valid && blk.issued) begin
      k_full_q <= k_full;
      v_full_q <= v_full;
    end
  end

  // appended tokens come from the bypass buffer, indexed from L - n
  assign append_index = APPEND_IDX_W'(blk.pos[APPEND_IDX_W-1:0] + APPEND_IDX_W'(token_q)
      - blk.mask_base[APPEND_IDX_W-1:0]);
  assign bypass.k_take = send && blk.bypass;
  assign bypass.k_job = blk.job;
  assign bypass.k_index = append_index;
  assign final_token = {1'b0, token_q} == blk.tokens - 1'b1;
  assign part_final = blk.last && final_token;
  assign dead = poisoned[blk.fslot] || bad_q || head_bad;

  // scale pairs, one per memory block; the block queue bounds them, so they need no ready
  /* verilator lint_off PINCONNECTEMPTY */
  bza_fetch_fifo #(
      .WIDTH($bits(scale_t)),
      .DEPTH(BLOCK_QUEUE_DEPTH)
  ) u_scales (
      .clk(clk),
      .rst_n(rst_n),
      .push(scale_valid),
      .push_data(scale),
      .pop(scale_pop),
      .head(scale_head),
      .empty(scale_empty),
      .full()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign scale_here = !blk.scaled || !scale_empty;
  assign head_bad = blk.scaled && !scale_empty && scale_head.bad;
  assign scale_pop = blk_pop && blk.scaled;

  // credits
  assign query_ok = started_q || query_credit_q != '0;
  assign drain_ok = drain_credit_q != '0;

  assign send = blk_valid && !dead && present && scale_here && query_ok
      && (!part_final || drain_ok) && !pull_full;
  assign kill_send = blk_valid && dead && !killed_q && query_ok && drain_ok;
  assign discard = blk_valid && dead && (killed_q || kill_send) && scale_here;
  assign blk_pop = (send && final_token) || discard;
  assign take_query = (send || kill_send) && !started_q;
  assign take_drain = (send && part_final) || kill_send;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token_q <= '0;
      started_q <= 1'b0;
      killed_q <= 1'b0;
      bad_q <= 1'b0;
      query_credit_q <= '0;
      drain_credit_q <= CREDIT_W'(1);
    end else begin
      if (blk_pop) begin
        token_q <= '0;
      end else if (send) begin
        token_q <= token_q + 1'b1;
      end
      if (blk_pop && blk.last) begin
        started_q <= 1'b0;
        killed_q  <= 1'b0;
        bad_q     <= 1'b0;
      end else begin
        if (blk_valid && head_bad) begin
          bad_q <= 1'b1;
        end
        if (send || kill_send) begin
          started_q <= 1'b1;
        end
        if (kill_send) begin
          killed_q <= 1'b1;
        end
      end
      query_credit_q <= query_credit_q + CREDIT_W'(query_commit) - CREDIT_W'(take_query);
      drain_credit_q <= drain_credit_q + CREDIT_W'(drain_free) - CREDIT_W'(take_drain);
    end
  end

  always_comb begin
    tok_next.job = blk.job;
    tok_next.pos = blk.pos + POS_W'(token_q);
    tok_next.mask_base = blk.mask_base;
    tok_next.qtok = blk.qtok;
    tok_next.k_scale = blk.bypass ? bypass.k_scale : scale_head.k_scale;
    tok_next.v_scale = blk.bypass ? bypass.v_scale : scale_head.v_scale;
    tok_next.first = !started_q;
    tok_next.last = part_final || kill_send;
    tok_next.kill = kill_send;
  end

  // the V slot stays busy until its pulls are done
  assign release_slot = blk.slot;

  // tokens awaiting their V pull
  assign pull_in.bypass = blk.bypass;
  assign pull_in.job = blk.job;
  assign pull_in.index = append_index;
  assign pull_in.pair = blk.pair;
  assign pull_in.slot = blk.slot;
  assign pull_in.token = token_q;

  assign pull = kv.v_req && !pull_empty;

  bza_fetch_fifo #(
      .WIDTH($bits(pull_t)),
      .DEPTH(PULL_QUEUE_DEPTH)
  ) u_pull (
      .clk(clk),
      .rst_n(rst_n),
      .push(send),
      .push_data(pull_in),
      .pop(pull),
      .head(pull_head),
      .empty(pull_empty),
      .full(pull_full)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < PORT_PAIRS; q++) begin
        for (int s = 0; s < REORDER_SLOTS; s++) begin
          owed_q[q][s] <= '0;
        end
      end
    end else begin
      for (int q = 0; q < PORT_PAIRS; q++) begin
        for (int s = 0; s < REORDER_SLOTS; s++) begin
          owed_q[q][s] <= owed_q[q][s]
              + OWED_W'(send && !blk.bypass && blk.pair == PAIR_W'(q)
                        && blk.slot == KV_SLOT_W'(s))
              - OWED_W'(pull && pull_head.pair == PAIR_W'(q)
                        && !pull_head.bypass && pull_head.slot == KV_SLOT_W'(s));
        end
      end
    end
  end

  // A block's slots are released when its first token goes out or when it is discarded, and
  // stay busy while the block is read and its V pulls are owed.
  assign release_head = (send || discard) && !released_q && blk.issued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released_q <= 1'b0;
    end else if (blk_pop) begin
      released_q <= 1'b0;
    end else if (release_head) begin
      released_q <= 1'b1;
    end
  end

  for (genvar q = 0; q < PORT_PAIRS; q++) begin : g_reading
    for (genvar s = 0; s < REORDER_SLOTS; s++) begin : g_slot
      assign reading[q][s] = blk_valid && released_q && blk.pair == PAIR_W'(q)
          && blk.slot == KV_SLOT_W'(s);
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign release_valid[p] = release_head && blk.pair == PAIR_W'(p / 2);
    if (p % 2 == 0) begin : g_k
      assign busy[p]   = reading[p/2];
      assign rd_en[p]  = send && !blk.bypass && k_port == PORT_W'(p);
      assign rd_row[p] = {blk.slot, token_q};
    end else begin : g_v
      for (genvar s = 0; s < REORDER_SLOTS; s++) begin : g_slot
        assign busy[p][s] = owed_q[p/2][s] != '0 || reading[p/2][s];
      end
      assign rd_en[p]  = pull && !pull_head.bypass && pull_head.pair == PAIR_W'(p / 2);
      assign rd_row[p] = {pull_head.slot, pull_head.token};
    end
  end

  // K output, two cycles after the decision
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q  <= 1'b0;
      tok_valid_q <= 1'b0;
    end else begin
      s1_valid_q  <= send || kill_send;
      tok_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (send || kill_send) begin
      s1_tok_q <= tok_next;
      s1_pair_q <= blk.pair;
      s1_bypass_q <= blk.bypass;
    end
    if (s1_valid_q) begin
      tok_q <= s1_tok_q;
      k_data_q <= s1_bypass_q ? bypass.k_data : rd_data[{s1_pair_q, 1'b0}];
    end
  end

  assign kv.tok_valid = tok_valid_q;
  assign kv.tok = tok_q;
  assign kv.k_data = k_data_q;

  // V output, V_PULL_LATENCY cycles after the pull
  assign bypass.v_take = pull && pull_head.bypass;
  assign bypass.v_job = pull_head.job;
  assign bypass.v_index = pull_head.index;

  always_ff @(posedge clk) begin
    if (pull) begin
      v_pair_q   <= pull_head.pair;
      v_bypass_q <= pull_head.bypass;
    end
    v_stage_q[0] <= v_bypass_q ? bypass.v_data : rd_data[{v_pair_q, 1'b1}];
    // the loop body is empty while V_PULL_LATENCY is 2
    // verilator coverage_off
    for (int i = 1; i < V_STAGES; i++) begin
      v_stage_q[i] <= v_stage_q[i-1];
    end
    // verilator coverage_on
  end

  assign kv.v_data = v_stage_q[V_STAGES-1];

  // partition end follows its last token out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_end_q <= 1'b0;
    end else begin
      part_end_q <= blk_pop && blk.last;
    end
  end

  always_ff @(posedge clk) begin
    if (blk_pop && blk.last) begin
      part_end_fslot_q <= blk.fslot;
    end
  end

  assign part_end = part_end_q;
  assign part_end_fslot = part_end_fslot_q;

endmodule
