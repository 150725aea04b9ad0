module bza_tracker
  import bza_pkg::*;
#(
    parameter int unsigned ENTRIES = TRACK_ENTRIES,
    parameter int unsigned READ_CHECKS = NUM_READ_CHECKS
) (
    input logic clk,
    input logic rst_n,
    bza_rsv_if.tracker rsv,
    bza_track_if.tracker read_check[READ_CHECKS],
    bza_track_if.tracker write_check
);

  logic [ENTRIES-1:0] occupied_q;
  logic [JOB_W-1:0] job_q[ENTRIES];
  logic [ADDR_W-1:0] first_q[ENTRIES];
  logic [ADDR_W-1:0] last_q[ENTRIES];
  logic [ENTRIES-1:0] older_q[ENTRIES];

  logic [ENTRIES-1:0] vacant;
  logic [ENTRIES-1:0] pick;
  logic [TRACK_W-1:0] pick_index;
  logic reserve;
  logic [ENTRIES-1:0] freed;

  // lowest vacant entry
  assign vacant = ~occupied_q;
  assign pick   = vacant & (~vacant + 1'b1);

  always_comb begin
    pick_index = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      pick_index |= pick[i] ? TRACK_W'(i) : '0;
    end
  end

  assign rsv.ready = rst_n && |vacant;
  assign rsv.entry = pick_index;
  assign reserve   = rsv.valid && rsv.ready;

  // Free and release act on the registered entries only, so a reservation made
  // in the cycle of a release of its own job is kept.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      freed[i] = (rsv.free_valid && rsv.free_entry == TRACK_W'(i))
          || (rsv.release_valid && job_q[i] == rsv.release_job);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupied_q <= '0;
    end else begin
      occupied_q <= (occupied_q & ~freed) | (reserve ? pick : '0);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < ENTRIES; i++) begin
      if (reserve && pick[i]) begin
        job_q[i]   <= rsv.job;
        first_q[i] <= rsv.first;
        last_q[i]  <= rsv.last;
      end
    end
  end

  // older_q[i][j] is set while entry i was reserved before entry j. A new
  // entry takes a cleared row and a column copied from the occupied set.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < ENTRIES; i++) begin
        older_q[i] <= '0;
      end
    end else if (reserve) begin
      for (int i = 0; i < ENTRIES; i++) begin
        for (int j = 0; j < ENTRIES; j++) begin
          if (pick[j]) begin
            older_q[i][j] <= occupied_q[i];
          end else if (pick[i]) begin
            older_q[i][j] <= 1'b0;
          end
        end
      end
    end
  end

  // read checks
  logic [READ_CHECKS-1:0] read_valid;
  logic [JOB_W-1:0] read_job[READ_CHECKS];
  logic [ADDR_W-1:0] read_first[READ_CHECKS];
  logic [ADDR_W-1:0] read_last[READ_CHECKS];
  logic [READ_CHECKS-1:0] read_hold;

  for (genvar port = 0; port < READ_CHECKS; port++) begin : g_read
    logic [ENTRIES-1:0] conflict;

    assign read_valid[port] = read_check[port].valid;
    assign read_job[port]   = read_check[port].job;
    assign read_first[port] = read_check[port].first;
    assign read_last[port]  = read_check[port].last;

    always_comb begin
      for (int i = 0; i < ENTRIES; i++) begin
        conflict[i] = occupied_q[i] && job_q[i] != read_job[port]
            && read_first[port] <= last_q[i] && first_q[i] <= read_last[port];
      end
    end

    assign read_hold[port] = read_valid[port] && |conflict;
    assign read_check[port].hold = read_hold[port];
  end

  // write check
  logic [ENTRIES-1:0] own;
  logic [ENTRIES-1:0] before_own;
  logic [ENTRIES-1:0] write_conflict;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      own[i] = occupied_q[i] && job_q[i] == write_check.job;
    end
    for (int i = 0; i < ENTRIES; i++) begin
      before_own[i] = |(older_q[i] & own);
      write_conflict[i] = occupied_q[i] && !own[i] && before_own[i]
          && write_check.first <= last_q[i] && first_q[i] <= write_check.last;
    end
  end

  assign write_check.hold = write_check.valid && |write_conflict;

endmodule
