module bza_sched
  import bza_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 8,
    parameter bit RESERVE_AT_ISSUE = 1'b1
) (
    input logic clk,
    input logic rst_n,

    bza_job_if.sink job_in,

    bza_part_if.source  part_walk,
    bza_part_if.source  part_query,
    bza_part_if.source  part_wb,
    bza_part_if.source  part_append,
    bza_grant_if.source grant_walk,

    bza_retire_if.sink retire_walk,
    bza_retire_if.sink retire_query,
    bza_retire_if.sink retire_fetch,
    bza_retire_if.sink retire_wb,

    bza_jobend_if.source job_end,

    input logic [NUM_JOBS-1:0] job_kill,

    input  logic               seq_clear_valid,
    input  logic [  SEQ_W-1:0] seq_clear_seq,
    output logic [NUM_SEQ-1:0] seq_failed,

    input logic             append_reserved_valid,
    input logic [JOB_W-1:0] append_reserved_job,
    input logic             append_failed_valid,
    input logic [JOB_W-1:0] append_failed_job
);

  localparam int unsigned RETIRE_UNITS = 4;
  localparam int unsigned RETIRE_FETCH = 2;

  // flag set sources
  localparam int unsigned SET_APPEND = 0;
  localparam int unsigned SET_QUEUE = 1;
  localparam int unsigned SET_ISSUE = 2;
  localparam int unsigned FLAG_SETS = 3;

  logic [SEQ_W-1:0] job_seq[NUM_JOBS];

  logic reserved_valid;
  logic [JOB_W-1:0] reserved_job;
  logic failed_valid;
  logic [JOB_W-1:0] failed_job;

  logic [RETIRE_UNITS-1:0] retire_valid;
  logic [RETIRE_UNITS-1:0][JOB_W-1:0] retire_job;

  logic [FLAG_SETS-1:0] flag_set_valid;
  logic [FLAG_SETS-1:0][SEQ_W-1:0] flag_set_seq;
  logic [FLAG_SETS-1:0] issue_set_valid;
  logic [NUM_SEQ-1:0] flag_set;
  logic [NUM_SEQ-1:0] flag_clear;

  logic start_valid;
  job_t start_job;
  logic [PART_CNT_W-1:0] start_count;
  logic start_failed;
  logic issue_busy;

  logic queue_drop_valid;
  logic [JOB_W-1:0] queue_drop_job;
  logic [SEQ_W-1:0] queue_drop_seq;
  logic queue_drop_append;
  logic queue_drop_dependency;

  logic issue_drop_valid;
  logic [JOB_W-1:0] issue_drop_job;
  logic [SEQ_W-1:0] issue_drop_seq;
  logic issue_drop_append;
  logic issue_drop_dependency;

  logic issue_release_valid;
  logic [JOB_W-1:0] issue_release_job;
  logic grant_release_valid;
  logic [JOB_W-1:0] grant_release_job;

  logic release_valid;
  part_t release_part;
  logic grant_full;
  logic grant_valid;
  logic grant_append_valid;
  part_t grant_part;
  logic issue_fire;
  logic issue_first;
  logic [JOB_W-1:0] issue_job;

  // input registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved_valid <= 1'b0;
      failed_valid   <= 1'b0;
      retire_valid   <= '0;
    end else begin
      reserved_valid <= append_reserved_valid;
      failed_valid <= append_failed_valid;
      retire_valid <= {retire_wb.valid, retire_fetch.valid, retire_query.valid, retire_walk.valid};
    end
  end

  always_ff @(posedge clk) begin
    reserved_job <= append_reserved_job;
    failed_job   <= append_failed_job;
    retire_job   <= {retire_wb.job, retire_fetch.job, retire_query.job, retire_walk.job};
  end

  always_ff @(posedge clk) begin
    if (job_in.valid && job_in.ready) job_seq[job_in.job.job] <= job_in.job.seq;
  end

  // sequence table
  assign flag_set_valid[SET_APPEND] = failed_valid;
  assign flag_set_seq[SET_APPEND] = job_seq[failed_job];
  assign flag_set_valid[SET_QUEUE] = queue_drop_valid && queue_drop_append;
  assign flag_set_seq[SET_QUEUE] = queue_drop_seq;
  assign flag_set_valid[SET_ISSUE] = issue_drop_valid && issue_drop_append;
  assign flag_set_seq[SET_ISSUE] = issue_drop_seq;

  always_comb begin
    flag_set = '0;
    for (int k = 0; k < FLAG_SETS; k++) begin
      if (flag_set_valid[k]) flag_set[flag_set_seq[k]] = 1'b1;
    end
    flag_clear = '0;
    if (seq_clear_valid) flag_clear[seq_clear_seq] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) seq_failed <= '0;
    else seq_failed <= (seq_failed & ~flag_clear) | flag_set;
  end

  // a job of the same sequence in the issue stage is always older than a job dropped from
  // the start queue, so the issue stage ignores that set
  always_comb begin
    issue_set_valid = flag_set_valid;
    issue_set_valid[SET_QUEUE] = 1'b0;
  end

  bza_sched_queue #(
      .DEPTH           (QUEUE_DEPTH),
      .FLAG_SETS       (FLAG_SETS),
      .SET_DROP        (SET_QUEUE),
      .RESERVE_AT_ISSUE(RESERVE_AT_ISSUE)
  ) u_queue (
      .clk                (clk),
      .rst_n              (rst_n),
      .in_valid           (job_in.valid),
      .in_ready           (job_in.ready),
      .in_job             (job_in.job),
      .in_failed          (seq_failed[job_in.job.seq]),
      .job_kill           (job_kill),
      .flag_set_valid     (flag_set_valid),
      .flag_set_seq       (flag_set_seq),
      .flag_clear_valid   (seq_clear_valid),
      .flag_clear_seq     (seq_clear_seq),
      .issue_release_valid(issue_release_valid),
      .issue_release_job  (issue_release_job),
      .grant_release_valid(grant_release_valid),
      .grant_release_job  (grant_release_job),
      .reserved_valid     (reserved_valid),
      .reserved_job       (reserved_job),
      .failed_valid       (failed_valid),
      .failed_job         (failed_job),
      .start_allowed      (!issue_busy),
      .start_valid        (start_valid),
      .start_job          (start_job),
      .start_count        (start_count),
      .start_failed       (start_failed),
      .drop_valid         (queue_drop_valid),
      .drop_job           (queue_drop_job),
      .drop_seq           (queue_drop_seq),
      .drop_append        (queue_drop_append),
      .drop_dependency    (queue_drop_dependency)
  );

  bza_sched_issue #(
      .FLAG_SETS(FLAG_SETS)
  ) u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .start_valid     (start_valid),
      .start_job       (start_job),
      .start_count     (start_count),
      .start_failed    (start_failed),
      .busy            (issue_busy),
      .job_kill        (job_kill),
      .flag_set_valid  (issue_set_valid),
      .flag_set_seq    (flag_set_seq),
      .flag_clear_valid(seq_clear_valid),
      .flag_clear_seq  (seq_clear_seq),
      .walk_ready      (part_walk.ready),
      .grant_room      (!grant_full),
      .part_valid      (release_valid),
      .part            (release_part),
      .fire            (issue_fire),
      .fire_first      (issue_first),
      .current_job     (issue_job),
      .drop_valid      (issue_drop_valid),
      .drop_job        (issue_drop_job),
      .drop_seq        (issue_drop_seq),
      .drop_append     (issue_drop_append),
      .drop_dependency (issue_drop_dependency),
      .release_valid   (issue_release_valid),
      .release_job     (issue_release_job)
  );

  bza_sched_track #(
      .RETIRE_UNITS(RETIRE_UNITS)
  ) u_track (
      .clk                  (clk),
      .rst_n                (rst_n),
      .retire_valid         (retire_valid),
      .retire_job           (retire_job),
      .issue_busy           (issue_busy),
      .issue_fire           (issue_fire),
      .issue_first          (issue_first),
      .issue_job            (issue_job),
      .queue_drop_valid     (queue_drop_valid),
      .queue_drop_job       (queue_drop_job),
      .queue_drop_dependency(queue_drop_dependency),
      .issue_drop_valid     (issue_drop_valid),
      .issue_drop_job       (issue_drop_job),
      .issue_drop_dependency(issue_drop_dependency),
      .end_valid            (job_end.valid),
      .end_job              (job_end.job),
      .end_status           (job_end.status)
  );

  bza_sched_grant #(
      .RESERVE_AT_ISSUE(RESERVE_AT_ISSUE)
  ) u_grant (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (release_valid),
      .in_part      (release_part),
      .full         (grant_full),
      .fetch_retire (retire_valid[RETIRE_FETCH]),
      .query_ready  (part_query.ready),
      .wb_ready     (part_wb.ready),
      .append_ready (part_append.ready),
      .part_valid   (grant_valid),
      .append_valid (grant_append_valid),
      .part         (grant_part),
      .grant_valid  (grant_walk.valid),
      .grant_job    (grant_walk.job),
      .release_valid(grant_release_valid),
      .release_job  (grant_release_job)
  );

  assign part_walk.valid = release_valid;
  assign part_walk.part = release_part;
  assign part_query.valid = grant_valid;
  assign part_query.part = grant_part;
  assign part_wb.valid = grant_valid;
  assign part_wb.part = grant_part;
  assign part_append.valid = grant_append_valid;
  assign part_append.part = grant_part;

endmodule
