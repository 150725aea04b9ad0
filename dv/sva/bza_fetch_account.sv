module bza_fetch_account
  import bza_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_PORTS-1:0] issue_push,
    input logic [NUM_PORTS-1:0] issue_empty,
    input logic [NUM_PORTS-1:0] port_full,
    input logic [NUM_PORTS-1:0] port_meta,
    input logic [NUM_PORTS-1:0] can_alloc,
    input logic block_valid,
    input logic block_pass,
    input logic block_wait,
    input logic block_full,
    input logic track_held,
    input logic merge_credit,
    input logic merge_query,
    input logic merge_scale,
    input logic walk_busy,
    input logic walk_grant,
    input logic walk_scale
);

  // reasons, numbered as in the performance section of the microarchitecture document
  localparam int STATE_OK = 0;
  localparam int STATE_SLOTS = 1;
  localparam int STATE_META = 2;
  localparam int STATE_WALK = 3;
  localparam int STATE_SCALE = 4;
  localparam int STATE_CREDIT = 5;
  localparam int STATE_EMPTY = 6;
  localparam int STATE_HELD = 7;
  localparam int STATE_GRANT = 8;
  localparam int STATE_QUEUE = 9;

  // credit waits of the merge head, a second count beside STATE_CREDIT
  localparam int CREDIT_NONE = 0;
  localparam int CREDIT_QUERY = 1;
  localparam int CREDIT_DRAIN = 2;

  import "DPI-C" function void bza_fetch_account(
    input int port,
    input int state
  );

  import "DPI-C" function void bza_fetch_credit(input int kind);

  function automatic int reason(input int p);
    if (issue_push[p]) begin
      return STATE_OK;
    end
    if (!issue_empty[p]) begin
      return (port_full[p] && port_meta[p]) ? STATE_META : STATE_OK;
    end
    if (!block_valid) begin
      return !walk_busy ? STATE_EMPTY : walk_grant ? STATE_GRANT : walk_scale ? STATE_SCALE
          : STATE_WALK;
    end
    if (track_held) begin
      return STATE_HELD;
    end
    if (block_pass) begin
      return STATE_OK;
    end
    if (block_wait || !can_alloc[p]) begin
      return merge_credit ? STATE_CREDIT : merge_scale ? STATE_SCALE
          : block_full ? STATE_QUEUE : STATE_SLOTS;
    end
    return STATE_OK;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        bza_fetch_account(p, reason(p));
      end
      bza_fetch_credit(!merge_credit ? CREDIT_NONE : merge_query ? CREDIT_QUERY : CREDIT_DRAIN);
    end
  end

endmodule

bind bza_fetch bza_fetch_account u_account (
    .clk(clk),
    .rst_n(rst_n),
    .issue_push(u_issue.arq_push),
    .issue_empty(u_issue.arq_empty),
    .port_full({
      g_port[3].u_rdport.outstanding_q == PORT_OUTSTANDING,
      g_port[2].u_rdport.outstanding_q == PORT_OUTSTANDING,
      g_port[1].u_rdport.outstanding_q == PORT_OUTSTANDING,
      g_port[0].u_rdport.outstanding_q == PORT_OUTSTANDING
    }),
    .port_meta({
      |u_hub.slot_busy_q[3], |u_hub.slot_busy_q[2], |u_hub.slot_busy_q[1], |u_hub.slot_busy_q[0]
    }),
    .can_alloc(can_alloc),
    .block_valid(blocks.valid),
    .block_pass(u_issue.skip || u_issue.v_wait_q),
    .block_wait(u_issue.blk_full || !u_issue.room),
    .block_full(u_issue.blk_full),
    .track_held(u_issue.track_valid && u_issue.track_hold),
    .merge_credit(u_merge.blk_valid && !u_merge.dead && u_merge.present
                  && !(u_merge.query_ok && (!u_merge.part_final || u_merge.drain_ok))),
    .merge_query(!u_merge.query_ok),
    .merge_scale(u_merge.blk_valid && !u_merge.dead && u_merge.present && !u_merge.scale_here),
    .walk_busy(|bza_top.walker.slot_busy),
    .walk_grant(bza_top.walker.slot_busy[bza_top.walker.u_out.out_slot_q]
                && !bza_top.walker.slot_granted[bza_top.walker.u_out.out_slot_q]),
    .walk_scale(!bza_top.walker.u_xlate.space)
);

module bza_append_account
  import bza_pkg::*;
  import bza_append_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [BYPASS_JOBS-1:0] slot_valid,
    input logic held,
    input logic take,
    input logic [JOB_W-1:0] take_job,
    input logic [LEN_W-1:0] take_len,
    input logic ready,
    input logic [JOB_W-1:0] ready_job,
    input logic ask,
    input logic [JOB_W-1:0] ask_job,
    input logic [BYPASS_JOBS-1:0] free,
    input append_job_t info[BYPASS_JOBS],
    input logic [BYPASS_JOBS-1:0] ended
);

  // events, numbered as in fetch_account.h
  localparam int EVENT_TAKE = 0;
  localparam int EVENT_READY = 1;
  localparam int EVENT_ASK = 2;
  localparam int EVENT_FREE = 3;

  import "DPI-C" function void bza_append_cycle(
    input int occupied,
    input int held
  );

  import "DPI-C" function void bza_append_event(
    input int kind,
    input int job,
    input int value
  );

  always @(posedge clk) begin
    if (rst_n) begin
      bza_append_cycle($countones(slot_valid), int'(held));
      if (take) begin
        bza_append_event(EVENT_TAKE, int'(take_job), int'(take_len));
      end
      if (ready) begin
        bza_append_event(EVENT_READY, int'(ready_job), 0);
      end
      if (ask) begin
        bza_append_event(EVENT_ASK, int'(ask_job), 0);
      end
      for (int slot = 0; slot < BYPASS_JOBS; slot++) begin
        if (free[slot]) begin
          bza_append_event(EVENT_FREE, int'(info[slot].job), int'(ended[slot]));
        end
      end
    end
  end

endmodule

// The merge asks for an appended token while its head block is a bypass record. The first
// token of a job is index 0, and its readiness is the lane output that writes its last quarter.
bind bza_top bza_append_account u_append_account (
    .clk(clk),
    .rst_n(rst_n),
    .slot_valid(append.slot_valid),
    .held(!sched.u_grant.empty && sched.u_grant.append_first && !sched.u_grant.append_ready
          && sched.u_grant.occupancy < FETCH_SLOTS && sched.u_grant.query_ready
          && sched.u_grant.wb_ready),
    .take(append.take_valid),
    .take_job(append.take_info.job),
    .take_len(append.part.part.job.len),
    .ready(append.quant_valid && append.quant_token_done && append.quant_token == '0),
    .ready_job(append.info[append.quant_slot].job),
    .ask(fetch.u_merge.blk_valid && fetch.u_merge.blk.bypass && !fetch.u_merge.dead
         && fetch.u_merge.token_q == '0
         && LEN_W'(fetch.u_merge.blk.pos) == fetch.u_merge.blk.mask_base),
    .ask_job(fetch.u_merge.blk.job),
    .free(append.free_now),
    .info(append.info),
    .ended(append.ended)
);

// The walker's read-ahead, and the hub's burst IDs and response regions. Partitions taken by the
// walker are reported by block table, so that tests can time an event from a release.
module bza_walk_account
  import bza_pkg::*;
  import bza_walk_pkg::*;
  import bza_fetch_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic take,
    input logic [ADDR_W-1:0] table_ptr,
    input logic grant,
    input logic [WSLOT_W-1:0] grant_slot,
    input pend_t pend[PEND_DEPTH],
    input logic [PEND_DEPTH-1:0] pend_done,
    input logic [PEND_W:0] pend_wr,
    input logic [PEND_W:0] pend_rd,
    input logic pend_full,
    input logic record_taken,
    input logic [WSLOT_W-1:0] record_slot,
    input logic scale_load,
    input logic scale_rsp,
    input logic [META_SLOTS-1:0] id_busy[NUM_PORTS],
    input logic [META_REGIONS-1:0] region_busy[NUM_PORTS],
    input logic [META_REGIONS-1:0] region_done[NUM_PORTS],
    input logic scale_no_slot
);

  // events, numbered as in fetch_account.h
  localparam int EVENT_GRANT = 0;
  localparam int EVENT_FIRST_RECORD = 1;
  localparam int EVENT_SCALE = 2;

  // state of a granted partition's first entry
  localparam int FIRST_READY = 0;
  localparam int FIRST_WAITING = 1;
  localparam int FIRST_ABSENT = 2;

  import "DPI-C" function void bza_walk_release(input longint table_ptr);
  import "DPI-C" function void bza_walk_cycle(
    input int pend_full,
    input int ids_busy,
    input int regions_busy,
    input int regions_answered,
    input int ports_out_of_regions,
    input int scale_no_slot
  );
  import "DPI-C" function void bza_walk_event(
    input int kind,
    input int value
  );

  longint cycle;
  longint grant_cycle[WALK_SLOTS];
  logic [WALK_SLOTS-1:0] first_owed;
  longint scale_loads[$];

  function automatic int first_state();
    for (int i = 0; i < PEND_DEPTH; i++) begin
      logic [PEND_W:0] index;
      index = pend_rd + (PEND_W + 1)'(i);
      if (index == pend_wr) begin
        return FIRST_ABSENT;
      end
      if (pend[index[PEND_W-1:0]].slot == grant_slot) begin
        return pend_done[index[PEND_W-1:0]] ? FIRST_READY : FIRST_WAITING;
      end
    end
    return FIRST_ABSENT;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle = 0;
      first_owed = '0;
      scale_loads.delete();
    end else begin
      int ids;
      int regions;
      int answered;
      int short_ports;
      cycle++;
      ids = 0;
      regions = 0;
      answered = 0;
      short_ports = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        ids += $countones(id_busy[p]);
        regions += $countones(region_busy[p]);
        answered += $countones(region_busy[p] & region_done[p]);
        short_ports += int'(&region_busy[p] && !(&id_busy[p]));
      end
      bza_walk_cycle(int'(pend_full), ids, regions, answered, short_ports, int'(scale_no_slot));
      if (take) begin
        bza_walk_release(longint'(table_ptr));
      end
      if (grant) begin
        bza_walk_event(EVENT_GRANT, first_state());
        grant_cycle[grant_slot] = cycle;
        first_owed[grant_slot]  = 1'b1;
      end
      if (record_taken && first_owed[record_slot]) begin
        first_owed[record_slot] = 1'b0;
        bza_walk_event(EVENT_FIRST_RECORD, int'(cycle - grant_cycle[record_slot]));
      end
      if (scale_load) begin
        scale_loads.push_back(cycle);
      end
      if (scale_rsp && scale_loads.size() != 0) begin
        bza_walk_event(EVENT_SCALE, int'(cycle - scale_loads.pop_front()));
      end
    end
  end

endmodule

bind bza_top bza_walk_account u_walk_account (
    .clk(clk),
    .rst_n(rst_n),
    .take(walker.part.valid && walker.part.ready),
    .table_ptr(walker.part.part.job.table_ptr),
    .grant(walker.grant.valid),
    .grant_slot(walker.grant_slot),
    .pend(walker.u_out.pend),
    .pend_done(walker.u_out.pend_done),
    .pend_wr(walker.u_out.wr_ptr),
    .pend_rd(walker.u_out.rd_ptr),
    .pend_full(!walker.u_xlate.space),
    .record_taken(walker.u_out.taken),
    .record_slot(walker.u_out.record_slot_q),
    .scale_load(walker.u_out.request_load),
    .scale_rsp(walker.scale_rd.rsp_valid),
    .id_busy(fetch.u_hub.slot_busy_q),
    .region_busy(fetch.u_hub.region_busy_q),
    .region_done(fetch.u_hub.region_done_q),
    .scale_no_slot(fetch.u_hub.held_q[META_REQ_SCALE] && !fetch.u_hub.port_found[META_REQ_SCALE])
);


module bza_query_account
  import bza_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic intake,
    input logic request_first,
    input logic request_last,
    input logic staged,
    input logic copy_first,
    input logic commit,
    input logic query_take,
    input logic drain_take,
    input logic drain_free,
    input logic copy_pending,
    input logic copy_read,
    input logic shadow_open,
    input logic request_valid,
    input logic request_ready,
    input logic response_last,
    input logic hub_go,
    input logic [PORT_W-1:0] hub_port
);

  // events, numbered as in fetch_account.h
  localparam int EVENT_INTAKE = 0;
  localparam int EVENT_REQUEST_FIRST = 1;
  localparam int EVENT_REQUEST_LAST = 2;
  localparam int EVENT_STAGED = 3;
  localparam int EVENT_COPY = 4;
  localparam int EVENT_COMMIT = 5;
  localparam int EVENT_QUERY_TAKE = 6;
  localparam int EVENT_DRAIN_TAKE = 7;
  localparam int EVENT_DRAIN_FREE = 8;

  // copy stage, numbered as in fetch_account.h
  localparam int COPY_IDLE = 0;
  localparam int COPY_READS = 1;
  localparam int COPY_SHADOW = 2;
  localparam int COPY_BUSY = 3;

  localparam int unsigned INFLIGHT_W = 8;

  logic [INFLIGHT_W-1:0] inflight_q;

  import "DPI-C" function void bza_query_cycle(
    input int copy,
    input int inflight
  );

  import "DPI-C" function void bza_query_event(input int kind);

  import "DPI-C" function void bza_query_burst(input int port);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + INFLIGHT_W'(request_valid && request_ready)
          - INFLIGHT_W'(response_last);
    end
  end

  function automatic int copy_state();
    if (!copy_pending) begin
      return COPY_IDLE;
    end
    if (copy_read || commit) begin
      return COPY_BUSY;
    end
    return shadow_open ? COPY_READS : COPY_SHADOW;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      bza_query_cycle(copy_state(), int'(inflight_q));
      if (intake) bza_query_event(EVENT_INTAKE);
      if (request_first) bza_query_event(EVENT_REQUEST_FIRST);
      if (request_last) bza_query_event(EVENT_REQUEST_LAST);
      if (staged) bza_query_event(EVENT_STAGED);
      if (copy_first) bza_query_event(EVENT_COPY);
      if (commit) bza_query_event(EVENT_COMMIT);
      if (query_take) bza_query_event(EVENT_QUERY_TAKE);
      if (drain_take) bza_query_event(EVENT_DRAIN_TAKE);
      if (drain_free) bza_query_event(EVENT_DRAIN_FREE);
      if (hub_go) bza_query_burst(int'(hub_port));
    end
  end

endmodule

// Every event comes once per partition and in partition order, so the testbench pairs the
// n-th event of each kind. The response count is taken at the loader, after the hub's buffer.
bind bza_top bza_query_account u_query_account (
    .clk(clk),
    .rst_n(rst_n),
    .intake(qload.accept),
    .request_first(qload.rq_start),
    .request_last(qload.rq_finish),
    .staged(qload.rs_complete),
    .copy_first(qload.copy_read && qload.copy_count == '0),
    .commit(qload.commit_now),
    .query_take(fetch.u_merge.take_query),
    .drain_take(fetch.u_merge.take_drain),
    .drain_free(drain.free),
    .copy_pending(qload.cp_pending && !qload.cp_skip),
    .copy_read(qload.copy_read),
    .shadow_open(qload.shadow_open),
    .request_valid(qload.query_rd.req_valid),
    .request_ready(qload.query_rd.req_ready),
    .response_last(qload.beat_take && qload.query_rd.rsp_last),
    .hub_go(fetch.u_hub.go && int'(fetch.u_hub.sel) == int'(META_REQ_QUERY)),
    .hub_port(fetch.u_hub.go_port)
);
