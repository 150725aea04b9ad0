module bza_tracker_chk
  import bza_pkg::*;
#(
    parameter int unsigned ENTRIES = TRACK_ENTRIES,
    parameter int unsigned READ_CHECKS = NUM_READ_CHECKS
) (
    input logic clk,
    input logic rst_n,
    input logic rsv_valid,
    input logic rsv_ready,
    input logic [JOB_W-1:0] rsv_job,
    input logic [ADDR_W-1:0] rsv_first,
    input logic [ADDR_W-1:0] rsv_last,
    input logic [TRACK_W-1:0] rsv_entry,
    input logic free_valid,
    input logic [TRACK_W-1:0] free_entry,
    input logic release_valid,
    input logic [JOB_W-1:0] release_job,
    input logic [READ_CHECKS-1:0] read_valid,
    input logic [JOB_W-1:0] read_job[READ_CHECKS],
    input logic [ADDR_W-1:0] read_first[READ_CHECKS],
    input logic [ADDR_W-1:0] read_last[READ_CHECKS],
    input logic [READ_CHECKS-1:0] read_hold,
    input logic write_valid,
    input logic [JOB_W-1:0] write_job,
    input logic [ADDR_W-1:0] write_first,
    input logic [ADDR_W-1:0] write_last,
    input logic write_hold,
    input logic [ENTRIES-1:0] occupied_q,
    input logic [JOB_W-1:0] job_q[ENTRIES],
    input logic [ADDR_W-1:0] first_q[ENTRIES],
    input logic [ADDR_W-1:0] last_q[ENTRIES],
    input logic [ENTRIES-1:0] older_q[ENTRIES]
);

  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);

  // A proof watches one entry and one pair of entries, held in registers whose
  // initial values the solver picks. Simulation watches every entry and pair.
`ifdef FORMAL
  localparam int unsigned WATCHED = 1;
`else
  localparam int unsigned WATCHED = ENTRIES;
`endif

  logic reserve;

  assign reserve = rsv_valid && rsv_ready;

  // occupied entries from the reservation port
  logic [ENTRIES-1:0] shadow_occupied;
  logic [ENTRIES-1:0] survive;
  logic [COUNT_W-1:0] occupied_count;

  // Release compares the tracker's own job numbers, which a_contents ties to the
  // reservations, so the occupancy proof needs no copy of the table.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      survive[i] = shadow_occupied[i] && !(free_valid && free_entry == TRACK_W'(i))
          && !(release_valid && job_q[i] == release_job);
    end
    occupied_count = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      occupied_count += COUNT_W'(shadow_occupied[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_occupied <= '0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        shadow_occupied[i] <= survive[i] || reserve && rsv_entry == TRACK_W'(i);
      end
    end
  end

  // environment
  logic free_legal;
  logic ranges_ordered;

  always_comb begin
    free_legal = !free_valid || 32'(free_entry) < ENTRIES && shadow_occupied[free_entry];
    ranges_ordered = (!rsv_valid || rsv_first <= rsv_last)
        && (!write_valid || write_first <= write_last);
    for (int port = 0; port < READ_CHECKS; port++) begin
      ranges_ordered &= !read_valid[port] || read_first[port] <= read_last[port];
    end
  end

  // Proofs take the environment rules as assumptions and simulation checks them.
`ifdef FORMAL
  m_free_legal :
  assume property (@(posedge clk) !rst_n || free_legal);

  m_ranges_ordered :
  assume property (@(posedge clk) !rst_n || ranges_ordered);
`else
  e_free_legal :
  assert property (@(posedge clk) !rst_n || free_legal)
  else $error("tracker freed an entry that is not occupied");

  e_ranges_ordered :
  assert property (@(posedge clk) !rst_n || ranges_ordered)
  else $error("tracker range ends before it starts");
`endif

  // allocation
  a_quiet_in_reset :
  assert property (@(posedge clk) rst_n || !rsv_ready)
  else $error("tracker ready in reset");

  a_ready_full :
  assert property (@(posedge clk) !rst_n || rsv_ready == (occupied_count != COUNT_W'(ENTRIES)))
  else $error("tracker ready does not follow the vacant entries");

  a_entry_vacant :
  assert property (@(posedge clk)
      !rst_n || !reserve || 32'(rsv_entry) < ENTRIES && !shadow_occupied[rsv_entry])
  else $error("tracker allocated an occupied entry");

  a_occupied :
  assert property (@(posedge clk) !rst_n || occupied_q == shadow_occupied)
  else $error("tracker occupied set differs from the reservations");

  // stored ranges
  for (genvar w = 0; w < WATCHED; w++) begin : g_watch
    logic [TRACK_W-1:0] entry;
    logic [JOB_W-1:0] watch_job;
    logic [ADDR_W-1:0] watch_first;
    logic [ADDR_W-1:0] watch_last;
    logic contents_match;

`ifdef FORMAL
    always_ff @(posedge clk) begin
      entry <= entry;
    end
`else
    assign entry = TRACK_W'(w);
`endif

    always_ff @(posedge clk) begin
      if (reserve && rsv_entry == entry) begin
        watch_job   <= rsv_job;
        watch_first <= rsv_first;
        watch_last  <= rsv_last;
      end
    end

    assign contents_match = job_q[entry] == watch_job && first_q[entry] == watch_first
        && last_q[entry] == watch_last;

    a_contents :
    assert property (@(posedge clk)
        !rst_n || 32'(entry) >= ENTRIES || !shadow_occupied[entry] || contents_match)
    else $error("tracker entry differs from its reservation");
  end

  // reservation order, one bit per pair
  for (genvar a = 0; a < WATCHED; a++) begin : g_order
    for (genvar b = 0; b < WATCHED; b++) begin : g_pair
      logic [TRACK_W-1:0] this_entry;
      logic [TRACK_W-1:0] other_entry;
      logic this_older;
      logic pair_live;

`ifdef FORMAL
      always_ff @(posedge clk) begin
        this_entry  <= this_entry;
        other_entry <= other_entry;
      end
`else
      assign this_entry  = TRACK_W'(a);
      assign other_entry = TRACK_W'(b);
`endif

      // the later of two reservations is the younger
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          this_older <= 1'b0;
        end else if (reserve && rsv_entry == other_entry) begin
          this_older <= 1'b1;
        end else if (reserve && rsv_entry == this_entry) begin
          this_older <= 1'b0;
        end
      end

      assign pair_live = this_entry != other_entry && 32'(this_entry) < ENTRIES
          && 32'(other_entry) < ENTRIES && shadow_occupied[this_entry]
          && shadow_occupied[other_entry];

      a_age :
      assert property (@(posedge clk)
          !rst_n || !pair_live || older_q[this_entry][other_entry] == this_older)
      else $error("tracker age matrix differs from the reservation order");
    end
  end

  // holds against the rules applied to the table
  logic [READ_CHECKS-1:0] expect_read_hold;
  logic expect_write_hold;

  function automatic logic overlaps(
      input logic [ADDR_W-1:0] first_a, input logic [ADDR_W-1:0] last_a,
      input logic [ADDR_W-1:0] first_b, input logic [ADDR_W-1:0] last_b);
    return first_a <= last_b && first_b <= last_a;
  endfunction

  always_comb begin
    for (int port = 0; port < READ_CHECKS; port++) begin
      expect_read_hold[port] = 1'b0;
      for (int i = 0; i < ENTRIES; i++) begin
        if (occupied_q[i] && job_q[i] != read_job[port] && overlaps(
                read_first[port], read_last[port], first_q[i], last_q[i]
            )) begin
          expect_read_hold[port] = read_valid[port];
        end
      end
    end
    expect_write_hold = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = 0; j < ENTRIES; j++) begin
        if (occupied_q[i] && job_q[i] != write_job && overlaps(
                write_first, write_last, first_q[i], last_q[i]
            ) && occupied_q[j] && job_q[j] == write_job && older_q[i][j]) begin
          expect_write_hold = write_valid;
        end
      end
    end
  end

  for (genvar port = 0; port < READ_CHECKS; port++) begin : g_read
    a_read_hold :
    assert property (@(posedge clk) !rst_n || read_hold[port] == expect_read_hold[port])
    else $error("tracker read hold differs from the overlap rule");
  end

  a_write_hold :
  assert property (@(posedge clk) !rst_n || write_hold == expect_write_hold)
  else $error("tracker write hold differs from the order rule");

  // Progress, as in the proof, with the bound taken from the run. The proof holds for every
  // bound on the hold time, and here the bound is the longest hold seen so far, the least one
  // that the run has kept.
`ifndef FORMAL
  localparam int unsigned AGE_W = 32;

  logic [ENTRIES-1:0] held;
  logic [JOB_W-1:0] held_job[ENTRIES];
  logic [AGE_W-1:0] age[ENTRIES];
  logic [AGE_W-1:0] longest;
  logic [AGE_W-1:0] longest_now;
  logic [AGE_W:0] full_run;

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

  always_comb begin
    longest_now = longest;
    for (int i = 0; i < ENTRIES; i++) begin
      if (held[i] && age[i] > longest_now) begin
        longest_now = age[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      longest  <= '0;
      full_run <= '0;
    end else begin
      longest <= longest_now;
      if (rsv_ready) begin
        full_run <= '0;
      end else if (full_run != '1) begin
        full_run <= full_run + 1'b1;
      end
    end
  end

  logic [ENTRIES-1:0] job_kept;
  logic [ENTRIES-1:0] held_through;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      job_kept[i] = !held[i] || job_q[i] == held_job[i];
      held_through[i] = !held[i] || (AGE_W + 1)'(age[i]) >= full_run;
    end
  end

  a_held :
  assert property (@(posedge clk) !rst_n || occupied_q == held && &job_kept)
  else $error("tracker entries differ from those held by the append path");

  a_held_through :
  assert property (@(posedge clk) !rst_n || &held_through)
  else $error("tracker full for longer than its oldest entry is held");

  a_ready_in_time :
  assert property (@(posedge clk) !rst_n || rsv_ready || full_run <= (AGE_W + 1)'(longest_now))
  else $error("tracker not ready for longer than the longest hold");
`endif

endmodule

bind bza_tracker bza_tracker_chk #(
    .ENTRIES(ENTRIES),
    .READ_CHECKS(READ_CHECKS)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rsv_valid(rsv.valid),
    .rsv_ready(rsv.ready),
    .rsv_job(rsv.job),
    .rsv_first(rsv.first),
    .rsv_last(rsv.last),
    .rsv_entry(rsv.entry),
    .free_valid(rsv.free_valid),
    .free_entry(rsv.free_entry),
    .release_valid(rsv.release_valid),
    .release_job(rsv.release_job),
    .read_valid(read_valid),
    .read_job(read_job),
    .read_first(read_first),
    .read_last(read_last),
    .read_hold(read_hold),
    .write_valid(write_check.valid),
    .write_job(write_check.job),
    .write_first(write_check.first),
    .write_last(write_check.last),
    .write_hold(write_check.hold),
    .occupied_q(occupied_q),
    .job_q(job_q),
    .first_q(first_q),
    .last_q(last_q),
    .older_q(older_q)
);
