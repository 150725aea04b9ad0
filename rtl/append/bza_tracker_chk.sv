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

  localparam int unsigned RANK_W = $clog2(ENTRIES);
  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);

  // shadow table, ordered by rank instead of an age matrix
  logic [ENTRIES-1:0] shadow_occupied;
  logic [ENTRIES-1:0][JOB_W-1:0] shadow_job;
  logic [ENTRIES-1:0][ADDR_W-1:0] shadow_first;
  logic [ENTRIES-1:0][ADDR_W-1:0] shadow_last;
  logic [ENTRIES-1:0][RANK_W-1:0] shadow_rank;
  logic [ENTRIES-1:0] survive;
  logic [COUNT_W-1:0] survivors;
  logic [COUNT_W-1:0] occupied_count;
  logic [ENTRIES-1:0][COUNT_W-1:0] younger_rank;
  logic reserve;

  assign reserve = rsv_valid && rsv_ready;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      survive[i] = shadow_occupied[i] && !(free_valid && free_entry == TRACK_W'(i))
          && !(release_valid && shadow_job[i] == release_job);
    end
    survivors = '0;
    occupied_count = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      survivors += COUNT_W'(survive[i]);
      occupied_count += COUNT_W'(shadow_occupied[i]);
    end
    for (int i = 0; i < ENTRIES; i++) begin
      younger_rank[i] = '0;
      for (int j = 0; j < ENTRIES; j++) begin
        younger_rank[i] += COUNT_W'(survive[j] && shadow_rank[j] < shadow_rank[i]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_occupied <= '0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (reserve && rsv_entry == TRACK_W'(i)) begin
          shadow_occupied[i] <= 1'b1;
          shadow_job[i] <= rsv_job;
          shadow_first[i] <= rsv_first;
          shadow_last[i] <= rsv_last;
          shadow_rank[i] <= RANK_W'(survivors);
        end else begin
          shadow_occupied[i] <= survive[i];
          shadow_rank[i] <= RANK_W'(younger_rank[i]);
        end
      end
    end
  end

  // expected holds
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
        if (shadow_occupied[i] && shadow_job[i] != read_job[port] && overlaps(
                read_first[port], read_last[port], shadow_first[i], shadow_last[i]
            )) begin
          expect_read_hold[port] = read_valid[port];
        end
      end
    end
    expect_write_hold = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = 0; j < ENTRIES; j++) begin
        if (shadow_occupied[i] && shadow_job[i] != write_job && overlaps(
                write_first, write_last, shadow_first[i], shadow_last[i]
            ) && shadow_occupied[j] && shadow_job[j] == write_job &&
                shadow_rank[i] < shadow_rank[j]) begin
          expect_write_hold = write_valid;
        end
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

  for (genvar port = 0; port < READ_CHECKS; port++) begin : g_read
    a_read_hold :
    assert property (@(posedge clk) !rst_n || read_hold[port] == expect_read_hold[port])
    else $error("tracker read hold differs from the overlap rule");
  end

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

  a_write_hold :
  assert property (@(posedge clk) !rst_n || write_hold == expect_write_hold)
  else $error("tracker write hold differs from the order rule");

  // stored ranges and order
  logic [ENTRIES-1:0] contents_match;
  logic [ENTRIES-1:0][ENTRIES-1:0] age_match;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      contents_match[i] = job_q[i] == shadow_job[i] && first_q[i] == shadow_first[i]
          && last_q[i] == shadow_last[i];
      for (int j = 0; j < ENTRIES; j++) begin
        age_match[i][j] = i == j || !occupied_q[i] || !occupied_q[j]
            || older_q[i][j] == (shadow_rank[i] < shadow_rank[j]);
      end
    end
  end

  a_age :
  assert property (@(posedge clk) !rst_n || &age_match)
  else $error("tracker age matrix differs from the reservation order");

  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    a_contents :
    assert property (@(posedge clk) !rst_n || !shadow_occupied[i] || contents_match[i])
    else $error("tracker entry differs from its reservation");

    a_rank_bound :
    assert property (@(posedge clk)
        !rst_n || !shadow_occupied[i] || COUNT_W'(shadow_rank[i]) < occupied_count)
    else $error("tracker shadow rank out of range");

    for (genvar j = i + 1; j < ENTRIES; j++) begin : g_pair
      a_rank_unique :
      assert property (@(posedge clk) !rst_n || !shadow_occupied[i] || !shadow_occupied[j]
          || shadow_rank[i] != shadow_rank[j])
      else $error("tracker shadow ranks collide");
    end
  end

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
