module bza_meta_hub_chk
  import bza_pkg::*;
  import bza_fetch_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_META_REQ-1:0] req_valid,
    input logic [NUM_META_REQ-1:0] req_ready,
    input logic [ADDR_W-1:0] req_addr[NUM_META_REQ],
    input logic [BEAT_IDX_W-1:0] req_beats_m1[NUM_META_REQ],
    input logic [NUM_META_REQ-1:0] req_narrow,
    input logic [NUM_JOBS-1:0] job_kill,
    input logic [NUM_JOBS-1:0] job_dep,
    input logic [NUM_META_REQ-1:0] held_q,
    input logic [JOB_W-1:0] held_job_q[NUM_META_REQ],
    input logic [NUM_META_REQ-1:0] held_check_q,
    input logic [NUM_META_REQ-1:0] hold,
    input logic [NUM_META_REQ-1:0] killed,
    input logic [NUM_META_REQ-1:0] order_full,
    input logic [NUM_META_REQ-1:0] eligible,
    input logic go,
    input logic [META_REQ_W-1:0] sel,
    input logic [NUM_META_REQ-1:0] rsp_valid,
    input logic [NUM_META_REQ-1:0] rsp_ready,
    input logic [AXI_DATA_W-1:0] rsp_data[NUM_META_REQ],
    input logic [NUM_META_REQ-1:0] rsp_last,
    input logic [NUM_META_REQ-1:0] rsp_err,
    input logic [NUM_PORTS-1:0] beat_valid,
    input logic [META_SLOT_W-1:0] beat_slot[NUM_PORTS],
    input logic [NUM_PORTS-1:0] arq_push,
    input logic [BEAT_IDX_W-1:0] issue_beats_m1,
    input logic [META_SLOT_W-1:0] go_slot,
    input logic [META_REGION_W-1:0] go_region,
    input logic [META_SLOTS-1:0] slot_busy_q[NUM_PORTS],
    input logic [META_REGION_W-1:0] slot_region_q[NUM_PORTS][META_SLOTS],
    input logic [BEAT_IDX_W-1:0] slot_count_q[NUM_PORTS][META_SLOTS],
    input logic [META_REGIONS-1:0] region_busy_q[NUM_PORTS],
    input logic [META_REGIONS-1:0] region_done_q[NUM_PORTS],
    input logic [NUM_PORTS-1:0] free_valid,
    input logic [META_REGION_W-1:0] free_region_idx[NUM_PORTS],
    input logic [$clog2(META_REGIONS+1)-1:0] hold_count_q[NUM_PORTS],
    input logic [NUM_META_REQ-1:0] order_push,
    input logic [NUM_META_REQ-1:0] drop_beat,
    input logic [PORT_W-1:0] go_port,
    input logic order_last,
    input r_beat_t beat[NUM_PORTS],
    input logic [NUM_PORTS-1:0] comb_ar_valid,
    input logic [NUM_PORTS-1:0] comb_ar_ready,
    input ar_req_t comb_ar[NUM_PORTS],
    input logic [NUM_PORTS-1:0] comb_burst_end,
    input logic [NUM_PORTS-1:0] arq_empty,
    input logic [NUM_PORTS-1:0] arq_pop,
    input logic [NUM_PORTS-1:0] meta_taken,
    input logic [NUM_PORTS-1:0] pick_comb,
    input logic [$clog2(META_SLOTS+1)-1:0] meta_count_q[NUM_PORTS],
    input logic [NUM_META_REQ-1:0] order_empty,
    input meta_order_t order_head[NUM_META_REQ],
    input logic [NUM_META_REQ-1:0] rsp_empty,
    input logic [NUM_META_REQ-1:0] rsp_full,
    input logic [NUM_META_REQ-1:0] inflight_q,
    input logic [NUM_PORTS-1:0] grant_any,
    input logic [META_REQ_W-1:0] grant_req[NUM_PORTS]
);

  for (genvar r = 0; r < NUM_META_REQ; r++) begin : g_req
    logic [ADDR_W-1:0] addr;
    logic [BEAT_IDX_W-1:0] beats_m1;
    logic [AXI_DATA_W-1:0] data;
    logic [ADDR_W+BEAT_IDX_W:0] request;
    logic [AXI_DATA_W+1:0] response;
    logic req_wait_q;
    logic rsp_wait_q;
    logic [ADDR_W+BEAT_IDX_W:0] request_q;
    logic [AXI_DATA_W+1:0] response_q;

    assign addr = req_addr[r];
    assign beats_m1 = req_beats_m1[r];
    assign data = rsp_data[r];
    assign request = {addr, beats_m1, req_narrow[r]};
    assign response = {data, rsp_last[r], rsp_err[r]};

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        req_wait_q <= 1'b0;
        rsp_wait_q <= 1'b0;
      end else begin
        req_wait_q <= req_valid[r] && !req_ready[r];
        rsp_wait_q <= rsp_valid[r] && !rsp_ready[r];
      end
    end

    always_ff @(posedge clk) begin
      request_q  <= request;
      response_q <= response;
    end

    a_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_wait_q |-> req_valid[r] && request == request_q)
    else $error("metadata request %0d changed before ready", r);

    a_req_shape :
    assert property (@(posedge clk) disable iff (!rst_n) req_valid[r] |->
        (req_narrow[r] && addr[2:0] == '0 && beats_m1 == '0)
        || (!req_narrow[r] && addr[BEAT_SHIFT-1:0] == '0))
    else $error("metadata request %0d misaligned", r);

    a_rsp_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsp_wait_q |-> rsp_valid[r] && response == response_q)
    else $error("metadata response %0d changed before ready", r);
  end

  // Answers in request order. Every piece issued and every dropped beat is queued for its
  // requester, and each returned beat is kept with the piece that its port and ID carried.
  // A piece's record is reused once the piece has been read, which bounds the records by the
  // order queues.
  localparam int unsigned PIECES = 128;
  localparam int unsigned PIECE_W = $clog2(PIECES);

  typedef struct packed {
    logic                  err;
    logic [AXI_DATA_W-1:0] data;
  } kept_beat_t;

  logic [PIECE_W-1:0] spare[$];
  logic [PIECE_W:0] owed[NUM_META_REQ][$];
  logic [PIECE_W-1:0] slot_piece[NUM_PORTS][META_SLOTS];
  kept_beat_t kept[PIECES][$];
  logic kept_err[PIECES];
  logic [BEAT_IDX_W-1:0] piece_beats_m1[PIECES];
  logic piece_last[PIECES];
  logic [BEAT_IDX_W-1:0] piece_read[PIECES];

  // the queues are model state, updated in the order of the cycle's events
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      spare.delete();
      for (int i = 0; i < PIECES; i++) begin
        spare.push_back(PIECE_W'(i));
      end
      for (int r = 0; r < NUM_META_REQ; r++) begin
        owed[r].delete();
      end
    end else begin
      for (int r = 0; r < NUM_META_REQ; r++) begin
        if (rsp_valid[r] && rsp_ready[r]) begin
          if (owed[r].size() == 0) begin
            $error("metadata requester %0d answered with nothing owed", r);
          end else if (owed[r][0][PIECE_W]) begin
            void'(owed[r].pop_front());
            if (!rsp_err[r]) begin
              $error("dropped beat of metadata requester %0d without an error", r);
            end
          end else begin
            logic [PIECE_W-1:0] piece;
            kept_beat_t kept_beat;
            piece = owed[r][0][PIECE_W-1:0];
            if (kept[piece].size() == 0) begin
              $error("metadata requester %0d answered before its beat returned", r);
            end else begin
              kept_beat = kept[piece].pop_front();
              if (rsp_data[r] != kept_beat.data) begin
                $error("metadata requester %0d answered out of request order", r);
              end
              if (rsp_err[r] != (r == META_REQ_DESC ? kept_beat.err : kept_err[piece])) begin
                $error("metadata requester %0d answered with the wrong error", r);
              end
              if (rsp_last[r] != (piece_last[piece] && piece_read[piece] == piece_beats_m1[piece])) begin
                $error("metadata requester %0d answered with the wrong last flag", r);
              end
            end
            if (piece_read[piece] == piece_beats_m1[piece]) begin
              void'(owed[r].pop_front());
              spare.push_back(piece);
            end
            piece_read[piece]++;
          end
        end
      end

      for (int p = 0; p < NUM_PORTS; p++) begin
        if (beat_valid[p]) begin
          logic [PIECE_W-1:0] piece;
          piece = slot_piece[p][beat_slot[p]];
          kept[piece].push_back('{err: beat[p].err, data: beat[p].data});
          kept_err[piece] = kept_err[piece] || beat[p].err;
        end
      end

      for (int r = 0; r < NUM_META_REQ; r++) begin
        if (drop_beat[r]) begin
          owed[r].push_back({1'b1, PIECE_W'(0)});
        end
        if (order_push[r] && spare.size() == 0) begin
          $error("more than %0d metadata pieces issued and unread", PIECES);
        end else if (order_push[r]) begin
          logic [PIECE_W-1:0] piece;
          piece = spare.pop_front();
          owed[r].push_back({1'b0, piece});
          slot_piece[go_port][go_slot] = piece;
          kept[piece].delete();
          kept_err[piece] = 1'b0;
          piece_beats_m1[piece] = issue_beats_m1;
          piece_last[piece] = order_last;
          piece_read[piece] = '0;
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // requesters whose reads stop with their job
  localparam logic [NUM_META_REQ-1:0] KILL_DROP = NUM_META_REQ'((1 << META_REQ_TABLE)
      | (1 << META_REQ_SCALE) | (1 << META_REQ_QUERY));

  logic [JOB_W-1:0] go_job;

  assign go_job = held_job_q[sel];

  a_kill_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      go && held_q[sel] && KILL_DROP[sel] |-> !job_kill[go_job])
  else $error("metadata request %0d of killed job %0d issued", sel, go_job);

  // append reads of a job marked by an older failed append
  localparam logic [NUM_META_REQ-1:0] MARK_DROP = NUM_META_REQ'((1 << META_REQ_SOURCE)
      | (1 << META_REQ_APPEND_SCALE));

  a_mark_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      go && held_q[sel] && MARK_DROP[sel] |-> !job_dep[go_job])
  else $error("append read %0d of marked job %0d issued", sel, go_job);

  // the walker and the append path take every beat that they are offered
  for (genvar r = 0; r < NUM_META_REQ; r++) begin : g_taker
    if (!META_HOLDING_READERS[r]) begin : g_check
      a_takes_answers :
      assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[r] |-> rsp_ready[r])
      else $error("metadata requester %0d left an answer untaken", r);
    end
  end

  // Progress of the readers that never hold, under a bound on the memory. A wait is counted
  // only in cycles in which no hub burst is older than MEMORY_BOUND, so a test that delays one
  // address range far beyond it is outside the assumption and does not fail here.
  localparam int unsigned MEMORY_BOUND = 1024;
  localparam int unsigned PROGRESS_BOUND = 7 * MEMORY_BOUND
      + META_ORDER_DEPTH * MAX_BURST_BEATS * NUM_META_REQ + 16;
  localparam int unsigned AGE_W = $clog2(MEMORY_BOUND + 2);
  localparam int unsigned WAIT_W = $clog2(PROGRESS_BOUND + 2);

  logic [AGE_W-1:0] slot_age_q[NUM_PORTS][META_SLOTS];
  logic [NUM_PORTS-1:0] port_overdue;
  logic overdue;
  logic [NUM_META_REQ-1:0] waiting;
  logic taker_issue;
  logic [WAIT_W-1:0] wait_q;
  logic [AGE_W-1:0] peak_age_q;
  logic [WAIT_W-1:0] peak_wait_q;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_age
    always_ff @(posedge clk) begin
      for (int s = 0; s < META_SLOTS; s++) begin
        if (!rst_n || (arq_push[p] && go_slot == META_SLOT_W'(s))) begin
          slot_age_q[p][s] <= '0;
        end else if (slot_busy_q[p][s] && slot_age_q[p][s] <= AGE_W'(MEMORY_BOUND)) begin
          slot_age_q[p][s] <= slot_age_q[p][s] + 1'b1;
        end
      end
    end

    always_comb begin
      port_overdue[p] = 1'b0;
      for (int s = 0; s < META_SLOTS; s++) begin
        if (slot_busy_q[p][s] && slot_age_q[p][s] > AGE_W'(MEMORY_BOUND)) begin
          port_overdue[p] = 1'b1;
        end
      end
    end
  end

  assign overdue = port_overdue != '0;
  assign waiting = held_q & ~killed & ~(hold & held_check_q) & ~order_full & ~META_HOLDING_READERS;
  assign taker_issue = go && !META_HOLDING_READERS[sel];

  always_ff @(posedge clk) begin
    if (!rst_n || waiting == '0 || taker_issue) begin
      wait_q <= '0;
    end else if (!overdue) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // longest burst and longest counted wait, for the testbench's report
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peak_age_q  <= '0;
      peak_wait_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int s = 0; s < META_SLOTS; s++) begin
          if (slot_busy_q[p][s] && slot_age_q[p][s] > peak_age_q) begin
            peak_age_q <= slot_age_q[p][s];
          end
        end
      end
      if (wait_q > peak_wait_q) begin
        peak_wait_q <= wait_q;
      end
    end
  end

  a_taker_progress :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q < WAIT_W'(PROGRESS_BOUND))
  else $error("no walker or append read issued for %0d cycles", wait_q);

  // round robin: while a requester stays eligible, each other requester issues at most once
  // before it
  localparam int unsigned PASSED_W = $clog2(NUM_META_REQ + 1);

  for (genvar r = 0; r < NUM_META_REQ; r++) begin : g_turn
    logic [PASSED_W-1:0] passed_q;

    always_ff @(posedge clk) begin
      if (!rst_n || !eligible[r] || (go && sel == META_REQ_W'(r))) begin
        passed_q <= '0;
      end else if (go) begin
        passed_q <= passed_q + 1'b1;
      end
    end

    a_turn :
    assert property (@(posedge clk) disable iff (!rst_n) passed_q < PASSED_W'(NUM_META_REQ))
    else $error("metadata requester %0d passed over %0d times", r, passed_q);
  end

  // Read-out candidates: the head piece has all its beats and the response queue has room
  // after this cycle's pop, counting the beat still being read. A port never idles while
  // one of its candidates waits, and a candidate that stays one is passed at most five times.
  logic [NUM_META_REQ-1:0] candidate;
  logic [NUM_META_REQ-1:0] served;

  for (genvar r = 0; r < NUM_META_REQ; r++) begin : g_read_out
    int unsigned queued;
    int unsigned leaving;
    logic [PASSED_W-1:0] skipped_q;

    assign queued = (rsp_full[r] ? 2 : (rsp_empty[r] ? 0 : 1)) + (inflight_q[r] ? 1 : 0);
    assign leaving = (rsp_valid[r] && rsp_ready[r]) ? 1 : 0;
    assign candidate[r] = !order_empty[r]
        && region_done_q[order_head[r].port][order_head[r].region]
        && queued < RSP_QUEUE_DEPTH + leaving;

    always_comb begin
      served[r] = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (grant_any[p] && grant_req[p] == META_REQ_W'(r)) begin
          served[r] = 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || !candidate[r] || served[r]) begin
        skipped_q <= '0;
      end else begin
        skipped_q <= skipped_q + 1'b1;
      end
    end

    a_read_candidate :
    assert property (@(posedge clk) disable iff (!rst_n) served[r] |-> candidate[r])
    else $error("metadata requester %0d read without a finished head or room", r);

    a_read_turn :
    assert property (@(posedge clk) disable iff (!rst_n) skipped_q < PASSED_W'(NUM_META_REQ))
    else $error("metadata requester %0d waited %0d cycles for its buffer", r, skipped_q);
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_serve
    logic [NUM_META_REQ-1:0] waiting_here;

    always_comb begin
      for (int r = 0; r < NUM_META_REQ; r++) begin
        waiting_here[r] = candidate[r] && order_head[r].port == PORT_W'(p);
      end
    end

    a_buffer_serves :
    assert property (@(posedge clk) disable iff (!rst_n)
        waiting_here != '0 |-> grant_any[p] && order_head[grant_req[p]].port == PORT_W'(p))
    else $error("port %0d buffer idle while a requester waits", p);
  end

  // An ID and a region are taken at issue. Every beat lands in the region of its ID within
  // the burst's length, so the R channel never waits for the hub.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [META_SLOT_W-1:0] slot;
    logic [META_SLOTS-1:0] busy;
    logic [META_REGION_W-1:0] region;
    logic [META_REGIONS-1:0] region_busy;
    logic [META_REGIONS-1:0] region_done;
    logic [BEAT_IDX_W-1:0] burst_beats_m1_q[META_SLOTS];
    logic [META_REGION_W-1:0] free_region;

    assign slot = beat_slot[p];
    assign busy = slot_busy_q[p];
    assign region = slot_region_q[p][slot];
    assign region_busy = region_busy_q[p];
    assign region_done = region_done_q[p];
    assign free_region = free_region_idx[p];

    always_ff @(posedge clk) begin
      if (arq_push[p]) begin
        burst_beats_m1_q[go_slot] <= issue_beats_m1;
      end
    end

    a_slot_free :
    assert property (@(posedge clk) disable iff (!rst_n) arq_push[p] |-> !busy[go_slot])
    else $error("metadata slot allocated twice on port %0d", p);

    a_region_free :
    assert property (@(posedge clk) disable iff (!rst_n) arq_push[p] |-> !region_busy[go_region])
    else $error("metadata region allocated twice on port %0d", p);

    a_beat_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat_valid[p] |-> busy[slot] && region_busy[region] && !region_done[region])
    else $error("metadata beat without a reserved slot and region on port %0d", p);

    a_beat_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat_valid[p] |-> slot_count_q[p][slot] <= burst_beats_m1_q[slot]
        && beat[p].last == (slot_count_q[p][slot] == burst_beats_m1_q[slot]))
    else $error("metadata beat outside its burst on port %0d", p);

    a_region_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_valid[p] |-> region_busy[free_region] && region_done[free_region])
    else $error("metadata region freed before its burst ended on port %0d", p);

    // regions of the job queue and the query loader, from the owner of each issue
    logic [META_REGIONS-1:0] holder_q;
    int unsigned held_regions;

    always_ff @(posedge clk) begin
      if (arq_push[p]) begin
        holder_q[go_region] <= META_HOLDING_READERS[sel];
      end
    end

    assign held_regions = $countones(region_busy & holder_q);

    a_hold_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
        held_regions <= META_REGIONS - 1 && held_regions == int'(hold_count_q[p]))
    else $error("holding readers have %0d regions of port %0d (count %0d)", held_regions, p,
                hold_count_q[p]);

    // metadata share of the port, hub and combiner together
    logic [$clog2(META_SLOTS+1)-1:0] count;
    logic [AXI_ID_W-1:0] request_id;
    logic comb_passed_q;
    logic hub_passed_q;
    logic [1:0] comb_outstanding_q;

    // the combiner's own bursts on the port
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        comb_outstanding_q <= '0;
      end else begin
        comb_outstanding_q <= comb_outstanding_q + 2'(comb_ar_ready[p]) - 2'(comb_burst_end[p]);
      end
    end

    a_comb_shared :
    assert property (@(posedge clk) disable iff (!rst_n)
        comb_ar_ready[p] && !arq_empty[p] |-> comb_outstanding_q < 2'd2)
    else $error("combiner took a third burst of port %0d while a hub read waited", p);

    assign count = meta_count_q[p];
    assign request_id = comb_ar[p].id;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        comb_passed_q <= 1'b0;
        hub_passed_q  <= 1'b0;
      end else if (meta_taken[p]) begin
        comb_passed_q <= !pick_comb[p] && comb_ar_valid[p];
        hub_passed_q  <= pick_comb[p] && !arq_empty[p];
      end
    end

    a_meta_share :
    assert property (@(posedge clk) disable iff (!rst_n) count <= ($clog2(
        META_SLOTS + 1
    ))'(META_SLOTS))
    else $error("more than %0d metadata bursts on port %0d", META_SLOTS, p);

    // hub and combiner bursts on the port, counted apart from the hub's own count
    logic [3:0] hub_outstanding_q;
    logic [3:0] bursts;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        hub_outstanding_q <= '0;
      end else begin
        hub_outstanding_q <= hub_outstanding_q + 4'(arq_pop[p]) - 4'(beat_valid[p] && beat[p].last);
      end
    end

    assign bursts = hub_outstanding_q + 4'(comb_outstanding_q);

    a_meta_ids :
    assert property (@(posedge clk) disable iff (!rst_n)
        bursts <= 4'(META_SLOTS) && bursts == 4'(count))
    else $error("port %0d has %0d hub and combiner bursts outstanding", p, bursts);

    a_meta_end :
    assert property (@(posedge clk) disable iff (!rst_n)
        (beat_valid[p] && beat[p].last) || comb_burst_end[p] |-> count != 0)
    else $error("metadata burst ends on port %0d with none outstanding", p);

    a_one_end :
    assert property (@(posedge clk) disable iff (!rst_n) !(beat_valid[p] && comb_burst_end[p]))
    else $error("hub and combiner beats on port %0d in one cycle", p);

    a_comb_turn :
    assert property (@(posedge clk) disable iff (!rst_n)
        comb_passed_q && meta_taken[p] && comb_ar_valid[p] && comb_outstanding_q < 2'd2
        |-> pick_comb[p])
    else $error("a waiting combiner burst passed twice by the hub on port %0d", p);

    a_hub_turn :
    assert property (@(posedge clk) disable iff (!rst_n)
        hub_passed_q && meta_taken[p] && !arq_empty[p] |-> !pick_comb[p])
    else $error("a waiting hub burst passed twice by the combiner on port %0d", p);

    a_comb_id :
    assert property (@(posedge clk) disable iff (!rst_n) comb_ar_valid[p] |->
        request_id >= AXI_ID_W'(COMB_ID_BASE)
        && request_id < AXI_ID_W'(COMB_ID_BASE + COMB_PORT_BURSTS))
    else $error("combiner burst on port %0d outside its IDs", p);

    a_comb_ready_reset :
    assert property (@(posedge clk) !rst_n |-> !comb_ar_ready[p])
    else $error("combiner address accepted in reset on port %0d", p);
  end

endmodule

bind bza_meta_hub bza_meta_hub_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .req_addr(req_addr),
    .req_beats_m1(req_beats_m1),
    .req_narrow(req_narrow),
    .job_kill(job_kill),
    .job_dep(job_dep),
    .held_q(held_q),
    .held_job_q(held_job_q),
    .held_check_q(held_check_q),
    .hold(hold),
    .killed(killed),
    .order_full(order_full),
    .eligible(eligible),
    .go(go),
    .sel(sel),
    .rsp_valid(rsp_valid),
    .rsp_ready(rsp_ready),
    .rsp_data(rsp_data),
    .rsp_last(rsp_last),
    .rsp_err(rsp_err),
    .beat_valid(beat_valid),
    .beat_slot(beat_slot),
    .arq_push(arq_push),
    .issue_beats_m1(arq_in.len[BEAT_IDX_W-1:0]),
    .go_slot(go_slot),
    .go_region(go_region),
    .slot_busy_q(slot_busy_q),
    .slot_region_q(slot_region_q),
    .slot_count_q(slot_count_q),
    .region_busy_q(region_busy_q),
    .region_done_q(region_done_q),
    .free_valid(free_valid),
    .free_region_idx(free_region_idx),
    .hold_count_q(hold_count_q),
    .order_push(order_push),
    .drop_beat(drop_beat),
    .go_port(go_port),
    .order_last(order_in.last),
    .beat(beat),
    .comb_ar_valid(comb_ar_valid),
    .comb_ar_ready(comb_ar_ready),
    .comb_ar(comb_ar),
    .comb_burst_end(comb_burst_end),
    .arq_empty(arq_empty),
    .arq_pop(arq_pop),
    .meta_taken(meta_taken),
    .pick_comb(pick_comb),
    .meta_count_q(meta_count_q),
    .order_empty(order_empty),
    .order_head(order_head),
    .rsp_empty(rsp_empty),
    .rsp_full(rsp_full),
    .inflight_q(inflight_q),
    .grant_any(grant_any),
    .grant_req(grant_req)
);
