module bza_sched_track
  import bza_pkg::*;
#(
    parameter int unsigned RETIRE_UNITS = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [RETIRE_UNITS-1:0]            retire_valid,
    input logic [RETIRE_UNITS-1:0][JOB_W-1:0] retire_job,

    input logic             issue_busy,
    input logic             issue_fire,
    input logic             issue_first,
    input logic [JOB_W-1:0] issue_job,

    input logic             queue_drop_valid,
    input logic [JOB_W-1:0] queue_drop_job,
    input logic             queue_drop_dependency,
    input logic             issue_drop_valid,
    input logic [JOB_W-1:0] issue_drop_job,
    input logic             issue_drop_dependency,

    output logic                end_valid,
    output logic    [JOB_W-1:0] end_job,
    output status_e             end_status
);

  localparam int unsigned OWED_W = PART_CNT_W + $clog2(RETIRE_UNITS);
  localparam int unsigned RETIRED_W = $clog2(RETIRE_UNITS + 1);

  logic [OWED_W-1:0] owed[NUM_JOBS];
  logic [NUM_JOBS-1:0] live;
  logic [NUM_JOBS-1:0] pending;
  logic [NUM_JOBS-1:0] pending_dependency;

  logic [NUM_JOBS-1:0] finished;
  logic [NUM_JOBS-1:0] grant;
  logic [JOB_W-1:0] grant_index;

  logic [RETIRED_W-1:0] retired[NUM_JOBS];
  logic end_valid_q;

  // a live job ends once it has left the issue stage and owes nothing
  always_comb begin
    for (int j = 0; j < NUM_JOBS; j++) begin
      finished[j] = live[j] && owed[j] == '0 && !(issue_busy && issue_job == JOB_W'(j));
    end
  end

  // lowest pending job first
  always_comb begin
    grant = '0;
    grant_index = '0;
    for (int j = NUM_JOBS - 1; j >= 0; j--) begin
      if (pending[j]) begin
        grant = '0;
        grant[j] = 1'b1;
        grant_index = JOB_W'(j);
      end
    end
  end

  // retirements owed per job
  always_comb begin
    for (int j = 0; j < NUM_JOBS; j++) begin
      retired[j] = '0;
      for (int u = 0; u < RETIRE_UNITS; u++) begin
        retired[j] += RETIRED_W'(retire_valid[u] && retire_job[u] == JOB_W'(j));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 0; j < NUM_JOBS; j++) owed[j] <= '0;
    end else begin
      for (int j = 0; j < NUM_JOBS; j++) begin
        owed[j] <= owed[j] + ((issue_fire && issue_job == JOB_W'(j)) ? OWED_W'(RETIRE_UNITS) : '0)
            - OWED_W'(retired[j]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live               <= '0;
      pending            <= '0;
      pending_dependency <= '0;
    end else begin
      for (int j = 0; j < NUM_JOBS; j++) begin
        if (issue_first && issue_job == JOB_W'(j)) live[j] <= 1'b1;
        else if (finished[j]) live[j] <= 1'b0;

        if (queue_drop_valid && queue_drop_job == JOB_W'(j)) begin
          pending[j] <= 1'b1;
          pending_dependency[j] <= queue_drop_dependency;
        end else if (issue_drop_valid && issue_drop_job == JOB_W'(j)) begin
          pending[j] <= 1'b1;
          pending_dependency[j] <= issue_drop_dependency;
        end else if (finished[j]) begin
          pending[j] <= 1'b1;
          pending_dependency[j] <= 1'b0;
        end else if (grant[j]) begin
          pending[j] <= 1'b0;
        end
      end
    end
  end

  // job end
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_valid_q <= 1'b0;
      end_job     <= '0;
      end_status  <= ST_OK;
    end else begin
      end_valid_q <= pending != '0;
      end_job     <= grant_index;
      end_status  <= pending_dependency[grant_index] ? ST_DEPENDENCY : ST_OK;
    end
  end

  assign end_valid = rst_n && end_valid_q;

endmodule
