module bza_sched_grant
  import bza_pkg::*;
#(
    parameter bit RESERVE_AT_ISSUE = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input  logic  in_valid,
    input  part_t in_part,
    output logic  full,

    input logic fetch_retire,

    input  logic  query_ready,
    input  logic  wb_ready,
    input  logic  append_ready,
    output logic  part_valid,
    output logic  append_valid,
    output part_t part,

    output logic             grant_valid,
    output logic [JOB_W-1:0] grant_job,

    output logic             release_valid,
    output logic [JOB_W-1:0] release_job
);

  localparam int unsigned INDEX_W = $clog2(RELEASE_AHEAD);
  localparam int unsigned PTR_W = INDEX_W + 1;
  localparam int unsigned OCCUPANCY_W = $clog2(FETCH_SLOTS + 1);

  part_t entries[RELEASE_AHEAD];
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [OCCUPANCY_W-1:0] occupancy;
  logic empty;
  logic append_first;
  logic fire;
  logic grant_q;

  assign empty = wr_ptr == rd_ptr;
  assign full = (wr_ptr - rd_ptr) == PTR_W'(RELEASE_AHEAD);
  assign part = entries[rd_ptr[INDEX_W-1:0]];

  // the append path takes the first partition of an append job with the other two
  assign append_first = part.job.append && part.index == '0;
  assign part_valid = rst_n && !empty && occupancy < OCCUPANCY_W'(FETCH_SLOTS) && query_ready
      && wb_ready && (append_ready || !append_first);
  assign append_valid = part_valid && append_first;
  assign fire = part_valid;

  assign release_valid = RESERVE_AT_ISSUE && fire && append_first;
  assign release_job = part.job.job;

  // released partitions in release order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
    end else begin
      if (in_valid) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (fire) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      entries[wr_ptr[INDEX_W-1:0]] <= in_part;
    end
  end

  // fetch path
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy <= '0;
    end else begin
      occupancy <= occupancy + OCCUPANCY_W'(fire) - OCCUPANCY_W'(fetch_retire);
    end
  end

  // grant pulse to the walker
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_q <= 1'b0;
    end else begin
      grant_q <= fire;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      grant_job <= part.job.job;
    end
  end

  assign grant_valid = rst_n && grant_q;

endmodule
