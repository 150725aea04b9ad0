module bza_sched_queue
  import bza_pkg::*;
#(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned FLAG_SETS = 3,
    parameter int unsigned SET_DROP = 1,
    parameter bit RESERVE_AT_ISSUE = 1'b1,
    localparam int unsigned ENTRY_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input  logic in_valid,
    output logic in_ready,
    input  job_t in_job,
    input  logic in_failed,

    input logic [NUM_JOBS-1:0] job_kill,

    input logic [FLAG_SETS-1:0]            flag_set_valid,
    input logic [FLAG_SETS-1:0][SEQ_W-1:0] flag_set_seq,
    input logic                            flag_clear_valid,
    input logic [    SEQ_W-1:0]            flag_clear_seq,

    input logic             issue_release_valid,
    input logic [JOB_W-1:0] issue_release_job,
    input logic             grant_release_valid,
    input logic [JOB_W-1:0] grant_release_job,
    input logic             reserved_valid,
    input logic [JOB_W-1:0] reserved_job,
    input logic             failed_valid,
    input logic [JOB_W-1:0] failed_job,

    input  logic                  start_allowed,
    output logic                  start_valid,
    output job_t                  start_job,
    output logic [PART_CNT_W-1:0] start_count,
    output logic                  start_failed,

    output logic             drop_valid,
    output logic [JOB_W-1:0] drop_job,
    output logic [SEQ_W-1:0] drop_seq,
    output logic             drop_append,
    output logic             drop_dependency
);

  typedef enum logic [1:0] {
    ENTRY_FREE,
    ENTRY_WAIT,
    ENTRY_HOLD
  } entry_state_e;

  entry_state_e entry_state[DEPTH];
  job_t [DEPTH-1:0] entry_job;
  logic [DEPTH-1:0] entry_dependency[DEPTH];
  logic [DEPTH-1:0] entry_older[DEPTH];
  logic [DEPTH-1:0] entry_killed;
  logic [DEPTH-1:0] entry_failed;
  logic [DEPTH-1:0] entry_failed_next;
  logic [DEPTH-1:0] count_done;
  logic [PART_CNT_W-1:0] entry_count[DEPTH];

  logic [DEPTH-1:0] free;
  logic [DEPTH-1:0] allocate;
  logic accept;

  logic [DEPTH-1:0] drop_ready;
  logic [DEPTH-1:0] start_ready;
  logic [DEPTH-1:0] drop_pick;
  logic [DEPTH-1:0] start_pick;
  logic [ENTRY_W-1:0] drop_index;
  logic [ENTRY_W-1:0] start_index;

  logic [DEPTH-1:0] release_hit;
  logic [DEPTH-1:0] leaving;
  logic [DEPTH-1:0] staying;
  logic [DEPTH-1:0] same_seq;
  logic [DEPTH-1:0] drop_older;
  logic [FLAG_SETS-1:0] entry_set_valid[DEPTH];
  logic in_failed_next;

  // allocation, lowest free entry
  always_comb begin
    for (int i = 0; i < DEPTH; i++) free[i] = entry_state[i] == ENTRY_FREE;
    allocate = free & ~(free - DEPTH'(1));
  end

  assign in_ready = rst_n && (free != '0);
  assign accept   = in_valid && in_ready;

  // candidates
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      drop_ready[i] = entry_state[i] == ENTRY_WAIT && (entry_killed[i] || entry_failed[i]);
      start_ready[i] = entry_state[i] == ENTRY_WAIT && !entry_killed[i] && !entry_failed[i]
          && entry_dependency[i] == '0 && count_done[i] && start_allowed;
    end
  end

  // oldest first
  always_comb begin
    drop_index  = '0;
    start_index = '0;
    for (int i = 0; i < DEPTH; i++) begin
      drop_pick[i]  = drop_ready[i] && (drop_ready & entry_older[i]) == '0;
      start_pick[i] = start_ready[i] && (start_ready & entry_older[i]) == '0;
      if (drop_pick[i]) drop_index = ENTRY_W'(i);
      if (start_pick[i]) start_index = ENTRY_W'(i);
    end
  end

  assign start_valid = start_pick != '0;
  assign start_job = entry_job[start_index];
  assign start_count = entry_count[start_index];
  assign start_failed = entry_failed_next[start_index];

  assign drop_valid = drop_pick != '0;
  assign drop_job = entry_job[drop_index].job;
  assign drop_seq = entry_job[drop_index].seq;
  assign drop_append = entry_job[drop_index].append;
  assign drop_dependency = entry_failed[drop_index];

  // held appends leave once reserved, failed or dropped unissued
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      release_hit[i] = entry_state[i] == ENTRY_HOLD
          && ((issue_release_valid && issue_release_job == entry_job[i].job)
           || (grant_release_valid && grant_release_job == entry_job[i].job)
           || (!RESERVE_AT_ISSUE && reserved_valid && reserved_job == entry_job[i].job)
           || (failed_valid && failed_job == entry_job[i].job));
      leaving[i] = drop_pick[i] || (start_pick[i] && !entry_job[i].append) || release_hit[i];
      staying[i] = entry_state[i] != ENTRY_FREE && !leaving[i];
      same_seq[i] = entry_job[i].seq == in_job.seq;
    end
  end

  // a dropped append fails only the jobs behind it, so entries older than the dropped one
  // ignore its flag set
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      drop_older[i] = 1'b0;
      for (int k = 0; k < DEPTH; k++) begin
        if (drop_pick[k] && entry_older[k][i]) drop_older[i] = 1'b1;
      end
      entry_set_valid[i] = flag_set_valid;
      if (drop_older[i]) entry_set_valid[i][SET_DROP] = 1'b0;
    end
  end

  // sequence flags
  for (genvar i = 0; i < DEPTH; i++) begin : g_flag
    bza_sched_flag_next #(
        .FLAG_SETS(FLAG_SETS)
    ) u_flag (
        .current    (entry_failed[i]),
        .seq        (entry_job[i].seq),
        .set_valid  (entry_set_valid[i]),
        .set_seq    (flag_set_seq),
        .clear_valid(flag_clear_valid),
        .clear_seq  (flag_clear_seq),
        .next       (entry_failed_next[i])
    );
  end

  bza_sched_flag_next #(
      .FLAG_SETS(FLAG_SETS)
  ) u_in_flag (
      .current    (in_failed),
      .seq        (in_job.seq),
      .set_valid  (flag_set_valid),
      .set_seq    (flag_set_seq),
      .clear_valid(flag_clear_valid),
      .clear_seq  (flag_clear_seq),
      .next       (in_failed_next)
  );

  // partition counts
  for (genvar i = 0; i < DEPTH; i++) begin : g_count
    bza_sched_count u_count (
        .clk     (clk),
        .rst_n   (rst_n),
        .start   (accept && allocate[i]),
        .len     (in_job.len),
        .part_len(in_job.cfg.part_len),
        .done    (count_done[i]),
        .count   (entry_count[i])
    );
  end

  // entry state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < DEPTH; i++) begin
        entry_state[i] <= ENTRY_FREE;
        entry_dependency[i] <= '0;
        entry_older[i] <= '0;
      end
      entry_killed <= '0;
      entry_failed <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (accept && allocate[i]) begin
          entry_state[i] <= ENTRY_WAIT;
          entry_dependency[i] <= staying & same_seq;
          entry_older[i] <= staying;
          entry_failed[i] <= in_failed_next;
        end else begin
          if (leaving[i]) entry_state[i] <= ENTRY_FREE;
          else if (start_pick[i]) entry_state[i] <= ENTRY_HOLD;
          entry_dependency[i] <= entry_dependency[i] & ~leaving & ~(accept ? allocate : '0);
          entry_older[i] <= entry_older[i] & ~(accept ? allocate : '0);
          entry_failed[i] <= entry_failed_next[i];
        end
        entry_killed[i] <= entry_state[i] != ENTRY_FREE && job_kill[entry_job[i].job];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (accept && allocate[i]) entry_job[i] <= in_job;
    end
  end

endmodule
