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
    input logic [NUM_META_REQ-1:0] held_q,
    input logic [JOB_W-1:0] held_job_q[NUM_META_REQ],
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
    input logic [META_SLOT_W-1:0] go_slot,
    input logic [META_SLOTS-1:0] slot_busy_q[NUM_PORTS],
    input logic [META_SLOTS-1:0] slot_done_q[NUM_PORTS],
    input r_beat_t beat[NUM_PORTS],
    input logic [NUM_PORTS-1:0] comb_ar_valid,
    input logic [NUM_PORTS-1:0] comb_ar_ready,
    input ar_req_t comb_ar[NUM_PORTS],
    input logic [NUM_PORTS-1:0] comb_burst_end,
    input logic [NUM_PORTS-1:0] arq_empty,
    input logic [NUM_PORTS-1:0] meta_taken,
    input logic [NUM_PORTS-1:0] pick_comb,
    input logic [$clog2(META_SLOTS+1)-1:0] meta_count_q[NUM_PORTS]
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

  // requesters whose reads stop with their job
  localparam logic [NUM_META_REQ-1:0] KILL_DROP = NUM_META_REQ'((1 << META_REQ_TABLE)
      | (1 << META_REQ_SCALE) | (1 << META_REQ_QUERY));

  logic [JOB_W-1:0] go_job;

  assign go_job = held_job_q[sel];

  a_kill_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      go && held_q[sel] && KILL_DROP[sel] |-> !job_kill[go_job])
  else $error("metadata request %0d of killed job %0d issued", sel, go_job);

  // response space is reserved before issue and beats land in it
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [META_SLOT_W-1:0] slot;
    logic [ META_SLOTS-1:0] busy;
    logic [ META_SLOTS-1:0] done;

    assign slot = beat_slot[p];
    assign busy = slot_busy_q[p];
    assign done = slot_done_q[p];

    a_slot_free :
    assert property (@(posedge clk) disable iff (!rst_n) arq_push[p] |-> !busy[go_slot])
    else $error("metadata slot allocated twice on port %0d", p);

    a_beat_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat_valid[p] |-> busy[slot] && !done[slot])
    else $error("metadata beat without a reserved slot on port %0d", p);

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
    .held_q(held_q),
    .held_job_q(held_job_q),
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
    .go_slot(go_slot),
    .slot_busy_q(slot_busy_q),
    .slot_done_q(slot_done_q),
    .beat(beat),
    .comb_ar_valid(comb_ar_valid),
    .comb_ar_ready(comb_ar_ready),
    .comb_ar(comb_ar),
    .comb_burst_end(comb_burst_end),
    .arq_empty(arq_empty),
    .meta_taken(meta_taken),
    .pick_comb(pick_comb),
    .meta_count_q(meta_count_q)
);
