module bza_meta_hub
  import bza_pkg::*;
  import bza_fetch_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_META_REQ-1:0] req_valid,
    output logic [NUM_META_REQ-1:0] req_ready,
    input logic [ADDR_W-1:0] req_addr[NUM_META_REQ],
    input logic [BEAT_IDX_W-1:0] req_beats_m1[NUM_META_REQ],
    input logic [NUM_META_REQ-1:0] req_narrow,
    input logic [NUM_META_REQ-1:0] req_check,
    input logic [JOB_W-1:0] req_job[NUM_META_REQ],
    output logic [NUM_META_REQ-1:0] check_valid,
    output logic [JOB_W-1:0] check_job[NUM_META_REQ],
    output logic [ADDR_W-1:0] check_first[NUM_META_REQ],
    output logic [ADDR_W-1:0] check_last[NUM_META_REQ],
    input logic [NUM_META_REQ-1:0] hold,
    input logic [NUM_JOBS-1:0] job_kill,
    input logic [NUM_JOBS-1:0] job_dep,
    output logic [NUM_META_REQ-1:0] rsp_valid,
    input logic [NUM_META_REQ-1:0] rsp_ready,
    output logic [AXI_DATA_W-1:0] rsp_data[NUM_META_REQ],
    output logic [NUM_META_REQ-1:0] rsp_last,
    output logic [NUM_META_REQ-1:0] rsp_err,
    output logic [NUM_PORTS-1:0] ar_valid,
    input logic [NUM_PORTS-1:0] ar_ready,
    output ar_req_t ar[NUM_PORTS],
    input logic [NUM_PORTS-1:0] beat_valid,
    input r_beat_t beat[NUM_PORTS],
    input logic [NUM_PORTS-1:0] comb_ar_valid,
    output logic [NUM_PORTS-1:0] comb_ar_ready,
    input ar_req_t comb_ar[NUM_PORTS],
    input logic [NUM_PORTS-1:0] comb_burst_end
);

  localparam int unsigned RSP_COUNT_W = $clog2(RSP_QUEUE_DEPTH + 1);
  localparam int unsigned UPPER_W = ADDR_W - BOUNDARY_SHIFT;
  localparam int unsigned META_COUNT_W = $clog2(META_SLOTS + 1);
  localparam int unsigned META_BUF_W = $clog2(META_BUF_DEPTH);

  if (RSP_QUEUE_DEPTH != 2) begin : g_depth_check
    $error("response queue occupancy is decoded for a depth of two");
  end

  // A descriptor of a killed job still ends that job, and an append killed after its
  // reservation still writes, so the reads of these requesters are issued for killed jobs.
  // The append reads of a job marked by an older failed append are dropped all the same.
  localparam logic [NUM_META_REQ-1:0] KILL_KEEP = NUM_META_REQ'((1 << META_REQ_DESC)
      | (1 << META_REQ_SOURCE) | (1 << META_REQ_APPEND_SCALE));
  localparam logic [NUM_META_REQ-1:0] MARK_DROP = NUM_META_REQ'((1 << META_REQ_SOURCE)
      | (1 << META_REQ_APPEND_SCALE));
  localparam int unsigned HOLD_COUNT_W = $clog2(META_REGIONS + 1);

  // holding slots
  logic [NUM_META_REQ-1:0] held_q;
  logic [ADDR_W-1:0] held_addr_q[NUM_META_REQ];
  logic [BEAT_IDX_W-1:0] held_beats_m1_q[NUM_META_REQ];
  logic [NUM_META_REQ-1:0] held_narrow_q;
  logic [NUM_META_REQ-1:0] held_check_q;
  logic [JOB_W-1:0] held_job_q[NUM_META_REQ];
  logic [ADDR_W-1:0] held_last_q[NUM_META_REQ];
  logic [ROOM_W-1:0] room[NUM_META_REQ];
  logic [ROOM_W-1:0] beats[NUM_META_REQ];
  logic [NUM_META_REQ-1:0] split;
  logic [BEAT_IDX_W-1:0] piece_m1[NUM_META_REQ];
  logic [NUM_META_REQ-1:0] stopped;
  logic [NUM_META_REQ-1:0] killed;
  logic [NUM_META_REQ-1:0] dropping_q;
  logic [NUM_META_REQ-1:0] drop_beat;
  logic [NUM_META_REQ-1:0] drop_final;

  // dispatch
  logic [PORT_W-1:0] next_port_q[NUM_META_REQ];
  logic [NUM_PORTS-1:0] port_free;
  logic [NUM_PORTS-1:0] hold_room;
  logic [HOLD_COUNT_W-1:0] hold_count_q[NUM_PORTS];
  logic [META_SLOT_W-1:0] free_slot[NUM_PORTS];
  logic [META_REGION_W-1:0] free_region[NUM_PORTS];
  logic [NUM_META_REQ-1:0] port_found;
  logic [PORT_W-1:0] port_pick[NUM_META_REQ];
  logic [NUM_META_REQ-1:0] eligible;
  logic [META_REQ_W-1:0] rr_q;
  logic go;
  logic [META_REQ_W-1:0] sel;
  logic [PORT_W-1:0] go_port;
  logic [META_SLOT_W-1:0] go_slot;
  logic [META_REGION_W-1:0] go_region;

  // port queues, burst slots and response regions
  logic [NUM_PORTS-1:0] arq_push;
  ar_req_t arq_in;
  logic [NUM_PORTS-1:0] arq_empty;
  logic [NUM_PORTS-1:0] arq_full;
  ar_req_t arq_head[NUM_PORTS];
  logic [NUM_PORTS-1:0] arq_pop;
  localparam int unsigned COMB_SHARED_BURSTS = 2;
  localparam int unsigned COMB_COUNT_W = $clog2(COMB_PORT_BURSTS + 1);

  logic [NUM_PORTS-1:0] pick_comb;
  logic [NUM_PORTS-1:0] comb_room;
  logic [COMB_COUNT_W-1:0] comb_count_q[NUM_PORTS];
  logic [NUM_PORTS-1:0] comb_won_q;
  logic [META_COUNT_W-1:0] meta_count_q[NUM_PORTS];
  logic [NUM_PORTS-1:0] meta_room;
  logic [NUM_PORTS-1:0] meta_taken;
  logic [NUM_PORTS-1:0] meta_end;
  logic [META_SLOTS-1:0] slot_busy_q[NUM_PORTS];
  logic [META_REGION_W-1:0] slot_region_q[NUM_PORTS][META_SLOTS];
  logic [BEAT_IDX_W-1:0] slot_count_q[NUM_PORTS][META_SLOTS];
  logic [META_REGIONS-1:0] region_busy_q[NUM_PORTS];
  logic [META_REGIONS-1:0] region_done_q[NUM_PORTS];
  logic [META_REGIONS-1:0] region_err_q[NUM_PORTS];
  logic [META_SLOT_W-1:0] beat_slot[NUM_PORTS];
  logic [META_REGION_W-1:0] beat_region[NUM_PORTS];
  logic [META_BUF_W-1:0] beat_addr[NUM_PORTS];
  logic [AXI_DATA_W-1:0] buf_data[NUM_PORTS];
  logic [NUM_PORTS-1:0] buf_err;

  // response order and read-out
  logic [NUM_META_REQ-1:0] order_push;
  meta_order_t order_in;
  meta_order_t order_head[NUM_META_REQ];
  logic [NUM_META_REQ-1:0] order_empty;
  logic [NUM_META_REQ-1:0] order_full;
  logic [BEAT_IDX_W-1:0] rd_beat_q[NUM_META_REQ];
  logic [NUM_META_REQ-1:0] head_final;
  logic [NUM_META_REQ-1:0] want;
  logic [NUM_META_REQ-1:0] granted;
  logic [META_REQ_W-1:0] port_rr_q[NUM_PORTS];
  logic [NUM_PORTS-1:0] grant_any;
  logic [META_REQ_W-1:0] grant_req[NUM_PORTS];
  logic [NUM_PORTS-1:0] free_valid;
  logic [META_REGION_W-1:0] free_region_idx[NUM_PORTS];
  logic [NUM_META_REQ-1:0] inflight_q;
  logic [PORT_W-1:0] inflight_port_q[NUM_META_REQ];
  logic [NUM_META_REQ-1:0] inflight_last_q;
  meta_rsp_t rsp_in[NUM_META_REQ];
  meta_rsp_t rsp_head[NUM_META_REQ];
  logic [NUM_META_REQ-1:0] rsp_empty;
  logic [NUM_META_REQ-1:0] rsp_full;
  logic [RSP_COUNT_W-1:0] rsp_count[NUM_META_REQ];
  logic [NUM_META_REQ-1:0] rsp_pop;

  function automatic logic [META_REQ_W-1:0] wrap_req(input logic [META_REQ_W:0] index);
    return (index >= (META_REQ_W + 1)'(NUM_META_REQ)) ? META_REQ_W'(index - NUM_META_REQ)
        : META_REQ_W'(index);
  endfunction

  // a request that must wait stays in its holding slot and stalls only its requester
  assign req_ready = ~held_q;

  for (genvar r = 0; r < NUM_META_REQ; r++) begin : g_piece
    // bursts that would cross 4 KB are cut at the boundary
    assign room[r] = ROOM_W'(BOUNDARY_BEATS) - ROOM_W'(held_addr_q[r][BOUNDARY_SHIFT-1:BEAT_SHIFT]);
    assign beats[r] = ROOM_W'(held_beats_m1_q[r]) + 1'b1;
    assign split[r] = !held_narrow_q[r] && beats[r] > room[r];
    assign piece_m1[r] = held_narrow_q[r] ? '0
        : split[r] ? BEAT_IDX_W'(room[r] - 1'b1) : held_beats_m1_q[r];
    assign eligible[r] = held_q[r] && !killed[r] && !(hold[r] && held_check_q[r])
        && !order_full[r] && port_found[r];

    // A killed job's held request is answered here with error beats, after its earlier bursts.
    // Once its first beat is dropped the rest follow, even if the kill bit falls.
    assign stopped[r] = (!KILL_KEEP[r] && job_kill[held_job_q[r]])
        || (MARK_DROP[r] && job_dep[held_job_q[r]]);
    assign killed[r] = held_q[r] && (stopped[r] || dropping_q[r]);
    assign drop_beat[r] = killed[r] && order_empty[r] && !inflight_q[r] && !rsp_full[r];
    assign drop_final[r] = drop_beat[r] && held_beats_m1_q[r] == '0;

    // tracker check of the piece that goes next
    assign check_valid[r] = held_q[r] && held_check_q[r];
    assign check_job[r] = held_job_q[r];
    assign check_first[r] = held_addr_q[r];
    assign check_last[r] = split[r] ? {held_addr_q[r][ADDR_W-1:BOUNDARY_SHIFT], {BOUNDARY_SHIFT{1'b1}}}
        : held_last_q[r];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
      dropping_q <= '0;
    end else begin
      for (int r = 0; r < NUM_META_REQ; r++) begin
        if (req_valid[r] && req_ready[r]) begin
          held_q[r] <= 1'b1;
        end else if ((go && sel == META_REQ_W'(r) && !split[r]) || drop_final[r]) begin
          held_q[r] <= 1'b0;
        end
        if (drop_beat[r]) begin
          dropping_q[r] <= !drop_final[r];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_META_REQ; r++) begin
      if (req_valid[r] && req_ready[r]) begin
        held_addr_q[r] <= req_addr[r];
        held_beats_m1_q[r] <= req_beats_m1[r];
        held_narrow_q[r] <= req_narrow[r];
        held_check_q[r] <= req_check[r];
        held_job_q[r] <= req_job[r];
        held_last_q[r] <= req_narrow[r] ? {req_addr[r][ADDR_W-1:3], 3'b111}
            : {req_addr[r][ADDR_W-1:BEAT_SHIFT] + (ADDR_W - BEAT_SHIFT)'(req_beats_m1[r]),
               {BEAT_SHIFT{1'b1}}};
      end else if (go && sel == META_REQ_W'(r) && split[r]) begin
        held_addr_q[r] <= {
          held_addr_q[r][ADDR_W-1:BOUNDARY_SHIFT] + UPPER_W'(1), BOUNDARY_SHIFT'(0)
        };
        held_beats_m1_q[r] <= held_beats_m1_q[r] - BEAT_IDX_W'(room[r]);
      end else if (drop_beat[r]) begin
        held_beats_m1_q[r] <= held_beats_m1_q[r] - 1'b1;
      end
    end
  end

  // A piece needs a free ID and a free region of its port. The ID returns at the burst's
  // last beat and the region once the requester has read the piece.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_free
    assign port_free[p] = !(&slot_busy_q[p]) && !(&region_busy_q[p]) && !arq_full[p];

    // The job queue and the query loader may leave their answers unread for as long as their
    // consumers stop, so together they keep one region of every port free for the others.
    assign hold_room[p] = hold_count_q[p] < HOLD_COUNT_W'(META_REGIONS - 1);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        hold_count_q[p] <= '0;
      end else begin
        hold_count_q[p] <= hold_count_q[p]
            + HOLD_COUNT_W'(arq_push[p] && META_HOLDING_READERS[sel])
            - HOLD_COUNT_W'(free_valid[p] && META_HOLDING_READERS[grant_req[p]]);
      end
    end

    always_comb begin
      free_slot[p] = '0;
      for (int s = META_SLOTS - 1; s >= 0; s--) begin
        if (!slot_busy_q[p][s]) begin
          free_slot[p] = META_SLOT_W'(s);
        end
      end
    end

    always_comb begin
      free_region[p] = '0;
      for (int g = META_REGIONS - 1; g >= 0; g--) begin
        if (!region_busy_q[p][g]) begin
          free_region[p] = META_REGION_W'(g);
        end
      end
    end
  end

  // port choice rotates per requester so its bursts spread over every port
  always_comb begin
    for (int r = 0; r < NUM_META_REQ; r++) begin
      port_found[r] = 1'b0;
      port_pick[r]  = '0;
      for (int i = NUM_PORTS - 1; i >= 0; i--) begin
        if (port_free[next_port_q[r]+PORT_W'(i)]
            && (!META_HOLDING_READERS[r] || hold_room[next_port_q[r]+PORT_W'(i)])) begin
          port_found[r] = 1'b1;
          port_pick[r]  = next_port_q[r] + PORT_W'(i);
        end
      end
    end
  end

  always_comb begin
    go  = 1'b0;
    sel = '0;
    for (int i = NUM_META_REQ - 1; i >= 0; i--) begin
      if (eligible[wrap_req({1'b0, rr_q}+(META_REQ_W+1)'(i))]) begin
        go  = 1'b1;
        sel = wrap_req({1'b0, rr_q} + (META_REQ_W + 1)'(i));
      end
    end
  end

  assign go_port   = port_pick[sel];
  assign go_slot   = free_slot[go_port];
  assign go_region = free_region[go_port];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rr_q <= '0;
      for (int r = 0; r < NUM_META_REQ; r++) begin
        next_port_q[r] <= PORT_W'(r);
      end
    end else if (go) begin
      rr_q <= wrap_req({1'b0, sel} + 1'b1);
      next_port_q[sel] <= go_port + 1'b1;
    end
  end

  // address queues to the ports
  assign arq_in.id   = AXI_ID_W'(META_ID_BASE) + AXI_ID_W'(go_slot);
  assign arq_in.addr = held_addr_q[sel];
  assign arq_in.len  = AXI_LEN_W'(piece_m1[sel]);
  assign arq_in.size = held_narrow_q[sel] ? SIZE_NARROW : SIZE_BEAT;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign arq_push[p] = go && go_port == PORT_W'(p);

    bza_fetch_fifo #(
        .WIDTH($bits(ar_req_t)),
        .DEPTH(AR_QUEUE_DEPTH)
    ) u_arq (
        .clk(clk),
        .rst_n(rst_n),
        .push(arq_push[p]),
        .push_data(arq_in),
        .pop(arq_pop[p]),
        .head(arq_head[p]),
        .empty(arq_empty[p]),
        .full(arq_full[p])
    );

    // The port's metadata input takes the hub's queue head or the combiner's address while
    // fewer than four metadata bursts are outstanding, and alternates when both wait. While a
    // hub read waits, the combiner keeps at most two bursts of the port, because with three
    // the scale-pair and Q reads beside a combine slowed enough to hold KV beats on the
    // R channel past the harness limit.
    assign meta_room[p] = meta_count_q[p] < META_COUNT_W'(META_SLOTS);
    assign comb_room[p] = arq_empty[p] || comb_count_q[p] < COMB_COUNT_W'(COMB_SHARED_BURSTS);
    assign pick_comb[p] = comb_ar_valid[p] && comb_room[p] && (arq_empty[p] || !comb_won_q[p]);
    assign ar_valid[p] = meta_room[p] && (!arq_empty[p] || (comb_ar_valid[p] && comb_room[p]));
    assign ar[p] = pick_comb[p] ? comb_ar[p] : arq_head[p];
    assign meta_taken[p] = ar_valid[p] && ar_ready[p];
    assign arq_pop[p] = meta_taken[p] && !pick_comb[p];
    assign comb_ar_ready[p] = meta_taken[p] && pick_comb[p];
    assign meta_end[p] = (beat_valid[p] && beat[p].last) || comb_burst_end[p];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        comb_won_q[p]   <= 1'b0;
        meta_count_q[p] <= '0;
        comb_count_q[p] <= '0;
      end else begin
        if (meta_taken[p]) begin
          comb_won_q[p] <= pick_comb[p];
        end
        meta_count_q[p] <= meta_count_q[p] + META_COUNT_W'(meta_taken[p])
            - META_COUNT_W'(meta_end[p]);
        comb_count_q[p] <= comb_count_q[p] + COMB_COUNT_W'(comb_ar_ready[p])
            - COMB_COUNT_W'(comb_burst_end[p]);
      end
    end

    // response buffer, 32-beat regions taken at issue
    assign beat_slot[p]   = beat[p].id[META_SLOT_W-1:0];
    assign beat_region[p] = slot_region_q[p][beat_slot[p]];
    assign beat_addr[p]   = {beat_region[p], slot_count_q[p][beat_slot[p]]};

    bza_ram_1r1w #(
        .DEPTH(META_BUF_DEPTH),
        .WIDTH(AXI_DATA_W)
    ) u_buf (
        .clk(clk),
        .wr_en(beat_valid[p]),
        .wr_addr(beat_addr[p]),
        .wr_data(beat[p].data),
        .rd_en(grant_any[p]),
        .rd_addr({order_head[grant_req[p]].region, rd_beat_q[grant_req[p]]}),
        .rd_data(buf_data[p])
    );

    // Each descriptor is one beat of its burst, so the descriptor reader gets the error of
    // its own beat and not the error of the whole slot.
    bza_ram_1r1w #(
        .DEPTH(META_BUF_DEPTH),
        .WIDTH(1)
    ) u_buf_err (
        .clk(clk),
        .wr_en(beat_valid[p]),
        .wr_addr(beat_addr[p]),
        .wr_data(beat[p].err),
        .rd_en(grant_any[p]),
        .rd_addr({order_head[grant_req[p]].region, rd_beat_q[grant_req[p]]}),
        .rd_data(buf_err[p])
    );

    assign free_valid[p] = grant_any[p] && head_final[grant_req[p]];
    assign free_region_idx[p] = order_head[grant_req[p]].region;

    // burst slots, one per ID
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_busy_q[p] <= '0;
        for (int s = 0; s < META_SLOTS; s++) begin
          slot_region_q[p][s] <= '0;
          slot_count_q[p][s]  <= '0;
        end
      end else begin
        for (int s = 0; s < META_SLOTS; s++) begin
          if (arq_push[p] && go_slot == META_SLOT_W'(s)) begin
            slot_busy_q[p][s]   <= 1'b1;
            slot_region_q[p][s] <= go_region;
            slot_count_q[p][s]  <= '0;
          end else if (beat_valid[p] && beat_slot[p] == META_SLOT_W'(s)) begin
            slot_count_q[p][s] <= slot_count_q[p][s] + 1'b1;
            if (beat[p].last) begin
              slot_busy_q[p][s] <= 1'b0;
            end
          end
        end
      end
    end

    // response regions
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        region_busy_q[p] <= '0;
        region_done_q[p] <= '0;
        region_err_q[p]  <= '0;
      end else begin
        for (int g = 0; g < META_REGIONS; g++) begin
          if (arq_push[p] && go_region == META_REGION_W'(g)) begin
            region_busy_q[p][g] <= 1'b1;
            region_done_q[p][g] <= 1'b0;
            region_err_q[p][g]  <= 1'b0;
          end else begin
            if (free_valid[p] && free_region_idx[p] == META_REGION_W'(g)) begin
              region_busy_q[p][g] <= 1'b0;
            end
            if (beat_valid[p] && beat_region[p] == META_REGION_W'(g)) begin
              if (beat[p].err) begin
                region_err_q[p][g] <= 1'b1;
              end
              if (beat[p].last) begin
                region_done_q[p][g] <= 1'b1;
              end
            end
          end
        end
      end
    end

    // one beat per cycle from this buffer, round robin over requesters
    always_comb begin
      grant_any[p] = 1'b0;
      grant_req[p] = '0;
      for (int i = NUM_META_REQ - 1; i >= 0; i--) begin
        if (want[wrap_req(
                {1'b0, port_rr_q[p]}+(META_REQ_W+1)'(i)
            )] && order_head[wrap_req(
                {1'b0, port_rr_q[p]}+(META_REQ_W+1)'(i)
            )].port == PORT_W'(p)) begin
          grant_any[p] = 1'b1;
          grant_req[p] = wrap_req({1'b0, port_rr_q[p]} + (META_REQ_W + 1)'(i));
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        port_rr_q[p] <= '0;
      end else if (grant_any[p]) begin
        port_rr_q[p] <= wrap_req({1'b0, grant_req[p]} + 1'b1);
      end
    end
  end

  // response order and read-out per requester
  assign order_in.port = go_port;
  assign order_in.region = go_region;
  assign order_in.beats_m1 = piece_m1[sel];
  assign order_in.last = !split[sel];

  for (genvar r = 0; r < NUM_META_REQ; r++) begin : g_req
    assign order_push[r] = go && sel == META_REQ_W'(r);

    bza_fetch_fifo #(
        .WIDTH($bits(meta_order_t)),
        .DEPTH(r == META_REQ_DESC ? META_DESC_ORDER_DEPTH : META_ORDER_DEPTH)
    ) u_order (
        .clk(clk),
        .rst_n(rst_n),
        .push(order_push[r]),
        .push_data(order_in),
        .pop(granted[r] && head_final[r]),
        .head(order_head[r]),
        .empty(order_empty[r]),
        .full(order_full[r])
    );

    assign head_final[r] = rd_beat_q[r] == order_head[r].beats_m1;
    assign rsp_pop[r] = rsp_valid[r] && rsp_ready[r];
    assign rsp_count[r] = rsp_full[r] ? RSP_COUNT_W'(2) : RSP_COUNT_W'(!rsp_empty[r]);

    // the response queue takes a beat only if it has room after this cycle's pop
    assign want[r] = !order_empty[r] && region_done_q[order_head[r].port][order_head[r].region]
        && ((RSP_COUNT_W + 1)'(rsp_count[r]) + (RSP_COUNT_W + 1)'(inflight_q[r])
            < (RSP_COUNT_W + 1)'(RSP_QUEUE_DEPTH) + (RSP_COUNT_W + 1)'(rsp_pop[r]));

    always_comb begin
      granted[r] = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (grant_any[p] && grant_req[p] == META_REQ_W'(r)) begin
          granted[r] = 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rd_beat_q[r]  <= '0;
        inflight_q[r] <= 1'b0;
      end else begin
        if (granted[r]) begin
          rd_beat_q[r] <= head_final[r] ? '0 : rd_beat_q[r] + 1'b1;
        end
        inflight_q[r] <= granted[r];
      end
    end

    always_ff @(posedge clk) begin
      if (granted[r]) begin
        inflight_port_q[r] <= order_head[r].port;
        inflight_last_q[r] <= head_final[r] && order_head[r].last;
      end
    end

    // the data of a dropped beat is left as it is
    assign rsp_in[r].data = buf_data[inflight_port_q[r]];
    assign rsp_in[r].last = drop_beat[r] ? drop_final[r] : inflight_last_q[r];
    if (r == META_REQ_DESC) begin : g_beat_err
      assign rsp_in[r].err = drop_beat[r] || buf_err[inflight_port_q[r]];
    end else begin : g_slot_err
      logic inflight_err_q;

      always_ff @(posedge clk) begin
        if (granted[r]) begin
          inflight_err_q <= region_err_q[order_head[r].port][order_head[r].region];
        end
      end

      assign rsp_in[r].err = drop_beat[r] || inflight_err_q;
    end

    bza_fetch_fifo #(
        .WIDTH($bits(meta_rsp_t)),
        .DEPTH(RSP_QUEUE_DEPTH)
    ) u_rsp (
        .clk(clk),
        .rst_n(rst_n),
        .push(inflight_q[r] || drop_beat[r]),
        .push_data(rsp_in[r]),
        .pop(rsp_pop[r]),
        .head(rsp_head[r]),
        .empty(rsp_empty[r]),
        .full(rsp_full[r])
    );

    assign rsp_valid[r] = !rsp_empty[r];
    assign rsp_data[r]  = rsp_head[r].data;
    assign rsp_last[r]  = rsp_head[r].last;
    assign rsp_err[r]   = rsp_head[r].err;
  end

endmodule
