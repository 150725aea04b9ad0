module bza_sched_chk
  import bza_pkg::*;
#(
    parameter int unsigned RETIRE_UNITS = 4,
    parameter int unsigned RETIRE_FETCH = 2
) (
    input logic clk,
    input logic rst_n,

    input logic job_valid,
    input logic job_ready,
    input job_t job,

    input logic  walk_valid,
    input logic  walk_ready,
    input part_t walk_part,
    input logic  query_valid,
    input logic  query_ready,
    input part_t query_part,
    input logic  wb_valid,
    input logic  wb_ready,
    input part_t wb_part,
    input logic  append_valid,
    input logic  append_ready,
    input part_t append_part,

    input logic             grant_valid,
    input logic [JOB_W-1:0] grant_job,

    input logic [RETIRE_UNITS-1:0]            retire_valid,
    input logic [RETIRE_UNITS-1:0][JOB_W-1:0] retire_job,

    input logic                end_valid,
    input logic    [JOB_W-1:0] end_job,
    input status_e             end_status,

    input logic [NUM_JOBS-1:0] job_kill
);

  localparam int unsigned COUNT_W = PART_CNT_W + 1;
  localparam int unsigned OCCUPANCY_W = $clog2(FETCH_SLOTS + 1) + 1;
  localparam int unsigned WAIT_W = $clog2(RELEASE_AHEAD + 1) + 1;
  localparam int unsigned RETIRE_WALK = 0;

  logic [NUM_JOBS-1:0] present;
  logic [COUNT_W-1:0] issued[NUM_JOBS];
  logic [COUNT_W-1:0] granted[NUM_JOBS];
  logic [COUNT_W-1:0] retired[RETIRE_UNITS][NUM_JOBS];
  logic [OCCUPANCY_W-1:0] occupancy;
  logic [WAIT_W-1:0] waiting;
  logic [FSLOT_W-1:0] fslot;
  localparam int unsigned SHADOW_W = $clog2(RELEASE_AHEAD);
  part_t released[RELEASE_AHEAD];
  logic [SHADOW_W-1:0] released_wr;
  logic [SHADOW_W-1:0] released_rd;
  part_t oldest;

  logic accept;
  logic issue;
  logic [JOB_W-1:0] issue_job;
  logic grant;
  logic [JOB_W-1:0] grant_part_job;
  logic [RETIRE_UNITS-1:0] retire_within;
  logic end_retired;

  assign accept = job_valid && job_ready;
  assign issue = walk_valid && walk_ready;
  assign issue_job = walk_part.job.job;
  assign grant = query_valid && query_ready;
  assign grant_part_job = query_part.job.job;
  assign oldest = released[released_rd];

  // the walker retires released partitions, the other units granted ones
  always_comb begin
    end_retired = 1'b1;
    for (int u = 0; u < RETIRE_UNITS; u++) begin
      retire_within[u] = (u == RETIRE_WALK) ? retired[u][retire_job[u]] < issued[retire_job[u]]
          : retired[u][retire_job[u]] < granted[retire_job[u]];
      if (retired[u][end_job] != issued[end_job]) end_retired = 1'b0;
    end
  end

  // shadow counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      present     <= '0;
      occupancy   <= '0;
      waiting     <= '0;
      fslot       <= '0;
      released_wr <= '0;
      released_rd <= '0;
      for (int j = 0; j < NUM_JOBS; j++) begin
        issued[j]  <= '0;
        granted[j] <= '0;
        for (int u = 0; u < RETIRE_UNITS; u++) retired[u][j] <= '0;
      end
    end else begin
      if (end_valid) present[end_job] <= 1'b0;
      if (accept) begin
        present[job.job] <= 1'b1;
        issued[job.job]  <= '0;
        granted[job.job] <= '0;
        for (int u = 0; u < RETIRE_UNITS; u++) retired[u][job.job] <= '0;
      end
      if (issue) begin
        issued[issue_job] <= issued[issue_job] + COUNT_W'(1);
        fslot <= fslot + FSLOT_W'(1);
      end
      if (grant) begin
        granted[grant_part_job] <= granted[grant_part_job] + COUNT_W'(1);
      end
      if (grant) released_rd <= released_rd + SHADOW_W'(1);
      if (issue) begin
        released[released_wr] <= walk_part;
        released_wr <= released_wr + SHADOW_W'(1);
      end
      for (int u = 0; u < RETIRE_UNITS; u++) begin
        if (retire_valid[u]) retired[u][retire_job[u]] <= retired[u][retire_job[u]] + COUNT_W'(1);
      end
      occupancy <= occupancy + OCCUPANCY_W'(grant) - OCCUPANCY_W'(retire_valid[RETIRE_FETCH]);
      waiting   <= waiting + WAIT_W'(issue) - WAIT_W'(grant);
    end
  end

  // job handshake
  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready |=> job_valid && $stable(
      job
  ));
  a_job_unused :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !present[job.job]);
  a_job_lengths :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> job.len != '0 && job.len <= LEN_W'(MAX_CONTEXT)
      && job.cfg.part_len[3:0] == '0 && job.cfg.part_len != '0
      && job.cfg.part_len <= LEN_W'(MAX_CONTEXT));

  // release
  a_release_ready :
  assert property (@(posedge clk) disable iff (!rst_n) walk_valid |-> walk_ready);
  a_part_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid |-> present[issue_job] && !job_kill[issue_job]);
  a_part_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid |-> COUNT_W'(walk_part.index) == issued[issue_job]
      && PART_CNT_W'(walk_part.index) < walk_part.count && walk_part.fslot == fslot);
  a_part_tokens :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid |-> walk_part.tokens != '0 && walk_part.tokens <= walk_part.job.cfg.part_len
      && LEN_W'(walk_part.first) + walk_part.tokens <= walk_part.job.len
      && walk_part.last == (LEN_W'(walk_part.first) + walk_part.tokens == walk_part.job.len));

  // grant, in release order and with the released partition
  a_grant_together :
  assert property (@(posedge clk) disable iff (!rst_n) query_valid == wb_valid);
  a_grant_all_ready :
  assert property (@(posedge clk) disable iff (!rst_n) query_valid |-> query_ready && wb_ready);
  a_grant_same :
  assert property (@(posedge clk) disable iff (!rst_n) query_valid |-> query_part == wb_part);
  a_grant_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      query_valid |-> waiting != '0 && query_part == oldest);
  a_grant_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) waiting <= WAIT_W'(RELEASE_AHEAD));
  a_grant_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) grant |=> grant_valid && grant_job == $past(
      grant_part_job
  ));
  a_grant_pulse_only :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> $past(grant));

  // append channel, first partition of an append job only, at its grant
  a_append_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      append_valid |-> query_valid && append_ready && append_part == query_part);
  a_append_every :
  assert property (@(posedge clk) disable iff (!rst_n)
      query_valid |-> append_valid == (query_part.job.append && query_part.index == '0));

  // fetch path
  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= OCCUPANCY_W'(FETCH_SLOTS));
  a_fetch_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid[RETIRE_FETCH] |-> occupancy != '0 || grant);

  // retirement
  for (genvar u = 0; u < RETIRE_UNITS; u++) begin : g_retire
    a_retire_issued :
    assert property (@(posedge clk) disable iff (!rst_n)
        retire_valid[u] |-> present[retire_job[u]] && retire_within[u]);
  end

  // job end
  a_end_once :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> present[end_job]);
  a_end_retired :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> end_retired);
  a_end_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid |-> end_status == ST_OK || end_status == ST_DEPENDENCY);
  a_end_unissued :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid && end_status == ST_DEPENDENCY |-> issued[end_job] == '0);

endmodule

bind bza_sched bza_sched_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .job_valid   (job_in.valid),
    .job_ready   (job_in.ready),
    .job         (job_in.job),
    .walk_valid  (part_walk.valid),
    .walk_ready  (part_walk.ready),
    .walk_part   (part_walk.part),
    .query_valid (part_query.valid),
    .query_ready (part_query.ready),
    .query_part  (part_query.part),
    .wb_valid    (part_wb.valid),
    .wb_ready    (part_wb.ready),
    .wb_part     (part_wb.part),
    .append_valid(part_append.valid),
    .append_ready(part_append.ready),
    .append_part (part_append.part),
    .grant_valid (grant_walk.valid),
    .grant_job   (grant_walk.job),
    .retire_valid({retire_wb.valid, retire_fetch.valid, retire_query.valid, retire_walk.valid}),
    .retire_job  ({retire_wb.job, retire_fetch.job, retire_query.job, retire_walk.job}),
    .end_valid   (job_end.valid),
    .end_job     (job_end.job),
    .end_status  (job_end.status),
    .job_kill    (job_kill)
);
