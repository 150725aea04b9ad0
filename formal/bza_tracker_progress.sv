// abc pdr does not finish with a 10-bit bound, so its task narrows the bound to
// 6 bits.
`ifndef PROGRESS_LIMIT_W
`define PROGRESS_LIMIT_W 10
`endif

module bza_tracker_progress
  import bza_pkg::*;
#(
    parameter int unsigned ENTRIES = TRACK_ENTRIES,
    parameter int unsigned LIMIT_W = `PROGRESS_LIMIT_W
) (
    input logic clk,
    input logic rst_n,
    input logic rsv_valid,
    input logic rsv_ready,
    input logic [JOB_W-1:0] rsv_job,
    input logic [TRACK_W-1:0] rsv_entry,
    input logic free_valid,
    input logic [TRACK_W-1:0] free_entry,
    input logic release_valid,
    input logic [JOB_W-1:0] release_job,
    input logic [ENTRIES-1:0] occupied_q,
    input logic [JOB_W-1:0] job_q[ENTRIES]
);

  localparam int unsigned AGE_W = LIMIT_W + 1;

  // The solver picks the limit with the initial state and it never changes, so
  // the proof holds for every limit below 2**LIMIT_W.
  logic [LIMIT_W-1:0] limit;

  always_ff @(posedge clk) begin
    limit <= limit;
  end

  // entries as the append path sees them
  logic reserve;
  logic [ENTRIES-1:0] held;
  logic [ENTRIES-1:0][JOB_W-1:0] held_job;
  logic [ENTRIES-1:0][AGE_W-1:0] age;

  assign reserve = rsv_valid && rsv_ready;

  always_ff @(posedge clk) begin
    for (int i = 0; i < ENTRIES; i++) begin
      if (!rst_n) begin
        held[i] <= 1'b0;
        age[i]  <= '0;
      end else if (reserve && rsv_entry == TRACK_W'(i)) begin
        held[i] <= 1'b1;
        held_job[i] <= rsv_job;
        age[i] <= '0;
      end else begin
        if ((free_valid && free_entry == TRACK_W'(i))
            || (release_valid && held_job[i] == release_job)) begin
          held[i] <= 1'b0;
        end
        if (held[i] && age[i] != '1) begin
          age[i] <= age[i] + 1'b1;
        end
      end
    end
  end

  // Every reserved entry is freed or released within the limit. This stands for
  // the write responses of the memory and is the only assumption.
  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    m_freed_in_time :
    assume property (@(posedge clk) !rst_n || !held[i] || age[i] <= AGE_W'(limit));
  end

  // cycles in a row without a vacant entry
  logic [AGE_W:0] full_run;

  always_ff @(posedge clk) begin
    if (!rst_n || rsv_ready) begin
      full_run <= '0;
    end else if (full_run != '1) begin
      full_run <= full_run + 1'b1;
    end
  end

  // Lemmas that make the bound inductive. Every entry held in the run of full
  // cycles has been held for at least that run.
  logic [ENTRIES-1:0] job_kept;
  logic [ENTRIES-1:0] held_through;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      job_kept[i] = !held[i] || job_q[i] == held_job[i];
      held_through[i] = !held[i] || (AGE_W + 1)'(age[i]) >= full_run;
    end
  end

  a_held :
  assert property (@(posedge clk) !rst_n || occupied_q == held && &job_kept);

  a_held_through :
  assert property (@(posedge clk) !rst_n || &held_through);

  a_ready_in_time :
  assert property (@(posedge clk) !rst_n || rsv_ready || full_run <= (AGE_W + 1)'(limit));

  // Cover three full cycles in a row. An assumption that ruled out a full table
  // would let the bound hold vacuously.
  c_full_run :
  cover property (@(posedge clk) rst_n && !rsv_ready && full_run == 3);

endmodule

bind bza_tracker bza_tracker_progress #(
    .ENTRIES(ENTRIES)
) u_progress (
    .clk(clk),
    .rst_n(rst_n),
    .rsv_valid(rsv.valid),
    .rsv_ready(rsv.ready),
    .rsv_job(rsv.job),
    .rsv_entry(rsv.entry),
    .free_valid(rsv.free_valid),
    .free_entry(rsv.free_entry),
    .release_valid(rsv.release_valid),
    .release_job(rsv.release_job),
    .occupied_q(occupied_q),
    .job_q(job_q)
);
