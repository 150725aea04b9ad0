module bza_sched_issue
  import bza_pkg::*;
#(
    parameter int unsigned FLAG_SETS = 3
) (
    input logic clk,
    input logic rst_n,

    input  logic                  start_valid,
    input  job_t                  start_job,
    input  logic [PART_CNT_W-1:0] start_count,
    input  logic                  start_failed,
    output logic                  busy,

    input logic [NUM_JOBS-1:0] job_kill,

    input logic [FLAG_SETS-1:0]            flag_set_valid,
    input logic [FLAG_SETS-1:0][SEQ_W-1:0] flag_set_seq,
    input logic                            flag_clear_valid,
    input logic [    SEQ_W-1:0]            flag_clear_seq,

    input  logic  walk_ready,
    input  logic  grant_room,
    output logic  part_valid,
    output part_t part,

    output logic             fire,
    output logic             fire_first,
    output logic [JOB_W-1:0] current_job,

    output logic             drop_valid,
    output logic [JOB_W-1:0] drop_job,
    output logic [SEQ_W-1:0] drop_seq,
    output logic             drop_append,
    output logic             drop_dependency,

    output logic             release_valid,
    output logic [JOB_W-1:0] release_job
);

  logic current_valid;
  job_t job;
  logic [PART_CNT_W-1:0] count;
  logic [PART_IDX_W-1:0] index;
  logic [LEN_W-1:0] first;
  logic [LEN_W-1:0] left;
  logic last;
  logic started;
  logic failed;
  logic failed_next;

  logic [FSLOT_W-1:0] fslot;

  logic killed;
  logic stop;
  logic [LEN_W-1:0] left_next;

  assign killed = job_kill[job.job];
  assign stop = current_valid && (killed || (failed && !started));

  // release to the walker, ahead of the fetch path
  assign part_valid = rst_n && current_valid && !stop && walk_ready && grant_room;
  assign fire = part_valid;
  assign fire_first = fire && !started;

  assign part.fslot = fslot;
  assign part.index = index;
  assign part.count = count;
  assign part.first = first[POS_W-1:0];
  assign part.tokens = last ? left : job.cfg.part_len;
  assign part.last = last;
  assign part.job = job;

  assign busy = current_valid;
  assign current_job = job.job;

  // unissued jobs end here, and their appends count as failed
  assign drop_valid = stop && !started;
  assign drop_job = job.job;
  assign drop_seq = job.seq;
  assign drop_append = job.append;
  assign drop_dependency = failed;

  // a held append leaves the start queue here only when it is dropped unreleased
  assign release_valid = current_valid && job.append && drop_valid;
  assign release_job = job.job;

  bza_sched_flag_next #(
      .FLAG_SETS(FLAG_SETS)
  ) u_flag (
      .current    (failed),
      .seq        (job.seq),
      .set_valid  (flag_set_valid),
      .set_seq    (flag_set_seq),
      .clear_valid(flag_clear_valid),
      .clear_seq  (flag_clear_seq),
      .next       (failed_next)
  );

  assign left_next = left - job.cfg.part_len;

  // current job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current_valid <= 1'b0;
    end else if (start_valid) begin
      current_valid <= 1'b1;
    end else if (stop || (fire && last)) begin
      current_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start_valid) begin
      job     <= start_job;
      count   <= start_count;
      index   <= '0;
      first   <= '0;
      left    <= start_job.len;
      last    <= start_job.len <= start_job.cfg.part_len;
      started <= 1'b0;
      failed  <= start_failed;
    end else begin
      failed <= failed_next;
      if (fire) begin
        index   <= index + PART_IDX_W'(1);
        first   <= first + job.cfg.part_len;
        left    <= left_next;
        last    <= left_next <= job.cfg.part_len;
        started <= 1'b1;
      end
    end
  end

  // fetch slots, numbered at release because every released partition is granted in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fslot <= '0;
    end else if (fire) begin
      fslot <= fslot + FSLOT_W'(1);
    end
  end

endmodule
