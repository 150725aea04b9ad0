module bza_wb_comb_chk
  import bza_pkg::*;
  import bza_wb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start_valid,
    input logic start_ready,
    input logic [COMB_ENTRY_W-1:0] start_entry,
    input logic [QTOK_W-1:0] start_qtok,
    input logic [PART_CNT_W-1:0] start_count,
    input logic [ADDR_W-1:0] start_scratch,
    input logic [COMB_ENTRIES-1:0] stop,
    input logic end_valid,
    input logic [COMB_ENTRY_W-1:0] end_entry,
    input logic error_valid,
    input logic error_ready,
    input logic [COMB_ENTRY_W-1:0] error_entry,
    input logic [ADDR_W-1:0] error_addr,
    input logic [NUM_PORTS-1:0] ar_valid,
    input logic [NUM_PORTS-1:0] ar_ready,
    input logic [AXI_ID_W-1:0] ar_id[NUM_PORTS],
    input logic [ADDR_W-1:0] ar_addr[NUM_PORTS],
    input logic [AXI_LEN_W-1:0] ar_len[NUM_PORTS],
    input logic [NUM_PORTS-1:0] beat_valid,
    input logic [AXI_ID_W-1:0] beat_id[NUM_PORTS],
    input logic [NUM_PORTS-1:0] beat_last,
    input logic [COMB_PORT_BURSTS-1:0] region_busy[NUM_PORTS],
    input logic issue,
    input logic [COMB_ENTRY_W-1:0] issue_entry,
    input logic [PORT_W-1:0] issue_port,
    input logic [COMB_REGION_W-1:0] issue_region,
    input logic free_valid,
    input logic [PORT_W-1:0] free_port,
    input logic [COMB_REGION_W-1:0] free_region,
    input logic [COMB_COUNT_W-1:0] received[NUM_PORTS][COMB_PORT_BURSTS],
    input logic order_push,
    input logic order_marker,
    input logic [COMB_ENTRY_W-1:0] order_entry,
    input logic order_mstar,
    input logic [COMB_BEAT_W-1:0] order_beats_m1,
    input logic order_row_end,
    input logic order_space,
    input logic order_empty,
    input logic read_idle,
    input logic [COMB_ENTRIES-1:0] read_held,
    input logic [COMB_ENTRIES-1:0] read_long,
    input logic reading_row,
    input logic [COMB_ENTRY_W-1:0] read_entry,
    input logic choosing,
    input logic marking,
    input logic [COMB_ENTRY_W-1:0] mark_entry,
    input logic turn_new,
    input logic [COMB_ENTRY_W-1:0] turn_pick,
    input logic turn_closed,
    input logic present_row,
    input logic [COMB_ENTRY_W-1:0] row_owner,
    input logic [COMB_ENTRIES-1:0] all_shown,
    input logic row_moved,
    input logic present_full,
    input logic out_valid,
    input logic out_take,
    input quarter_t out_meta
);

  localparam int unsigned BOUNDARY_BYTES = 4096;

  // nothing is offered or accepted in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !start_ready && !end_valid && !error_valid &&
                   ar_valid == '0 && !out_valid)
  else $error("combiner handshake active in reset");

  // the queue holds an offered entry until it is taken or stopped
  logic [COMB_ENTRY_W+PART_CNT_W+ADDR_W-1:0] start_fields;

  assign start_fields = {start_entry, start_count, start_scratch};

  logic start_wait_q;
  logic [COMB_ENTRY_W+PART_CNT_W+ADDR_W-1:0] start_fields_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_wait_q <= 1'b0;
    end else begin
      start_wait_q <= start_valid && !start_ready && !stop[start_entry];
    end
    start_fields_q <= start_fields;
  end

  a_start_stable :
  assert property (@(posedge clk) disable iff (!rst_n) start_wait_q |->
                   stop[start_fields_q[PART_CNT_W+ADDR_W+:COMB_ENTRY_W]] ||
                   (start_valid && start_fields == start_fields_q))
  else $error("combine start withdrawn or changed before it was taken");

  a_start_count :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |->
                   start_count >= PART_CNT_W'(2) && start_scratch[5:0] == '0)
  else $error("combine started with fewer than two partitions or an unaligned scratch area");

  // every entry taken ends exactly once
  logic [COMB_ENTRIES-1:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      for (int e = 0; e < COMB_ENTRIES; e++) begin
        if (start_valid && start_ready && start_entry == COMB_ENTRY_W'(e)) begin
          held[e] <= 1'b1;
        end else if (end_valid && end_entry == COMB_ENTRY_W'(e)) begin
          held[e] <= 1'b0;
        end
      end
    end
  end

  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid && start_ready |->
                   !held[start_entry])
  else $error("combiner took entry %0d while it still held it", start_entry);

  a_end_held :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> held[end_entry])
  else $error("combiner ended entry %0d that it did not hold", end_entry);

  a_error_held :
  assert property (@(posedge clk) disable iff (!rst_n) error_valid |-> held[error_entry])
  else $error("read error reported for entry %0d that the combiner does not hold", error_entry);

  logic error_wait_q;
  logic [COMB_ENTRY_W+ADDR_W-1:0] error_fields_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_wait_q <= 1'b0;
    end else begin
      error_wait_q <= error_valid && !error_ready;
    end
    error_fields_q <= {error_entry, error_addr};
  end

  a_error_stable :
  assert property (@(posedge clk) disable iff (!rst_n) error_wait_q |->
                   error_valid && {error_entry, error_addr} == error_fields_q)
  else $error("combiner read error withdrawn or changed before it was taken");

  // addresses to the ports
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0] len;
    logic [AXI_ID_W-1:0] rid;
    logic [COMB_REGION_W-1:0] beat_region;
    logic [COMB_REGION_W-1:0] ar_region;

    assign id = ar_id[p];
    assign addr = ar_addr[p];
    assign len = ar_len[p];
    assign rid = beat_id[p];
    assign beat_region = COMB_REGION_W'(rid - AXI_ID_W'(COMB_ID_BASE));
    assign ar_region = COMB_REGION_W'(id - AXI_ID_W'(COMB_ID_BASE));

    // the fields are compared with registered copies, as elsewhere in these checkers
    logic ar_wait_q;
    logic [AXI_ID_W+ADDR_W+AXI_LEN_W-1:0] ar_fields;
    logic [AXI_ID_W+ADDR_W+AXI_LEN_W-1:0] ar_fields_q;

    assign ar_fields = {id, addr, len};

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ar_wait_q <= 1'b0;
      end else begin
        ar_wait_q <= ar_valid[p] && !ar_ready[p];
      end
      ar_fields_q <= ar_fields;
    end

    a_ar_stable :
    assert property (@(posedge clk) disable iff (!rst_n) ar_wait_q |->
                     ar_valid[p] && ar_fields == ar_fields_q)
    else $error("combiner address on port %0d withdrawn or changed before it was taken", p);

    a_ar_shape :
    assert property (@(posedge clk) disable iff (!rst_n) ar_valid[p] |->
                     addr[5:0] == '0 && len < AXI_LEN_W'(MAX_BURST_BEATS) &&
                     14'(addr[11:0]) + (14'(len) + 14'd1) * 14'd64 <= 14'(BOUNDARY_BYTES))
    else $error("combiner burst on port %0d misaligned, too long or across 4 KB", p);

    // an address leaves only for a region reserved to it, and a beat lands only in one
    a_ar_region :
    assert property (@(posedge clk) disable iff (!rst_n) ar_valid[p] |->
                     id >= AXI_ID_W'(COMB_ID_BASE) &&
                     id < AXI_ID_W'(COMB_ID_BASE + COMB_PORT_BURSTS) &&
                     region_busy[p][ar_region])
    else $error("combiner address on port %0d without a reserved region", p);

    a_beat_region :
    assert property (@(posedge clk) disable iff (!rst_n) beat_valid[p] |->
                     rid >= AXI_ID_W'(COMB_ID_BASE) &&
                     rid < AXI_ID_W'(COMB_ID_BASE + COMB_PORT_BURSTS) &&
                     region_busy[p][beat_region])
    else $error("combiner beat on port %0d for a region that is not reserved", p);

    for (genvar r = 0; r < COMB_PORT_BURSTS; r++) begin : g_region
      logic [COMB_COUNT_W-1:0] count;

      assign count = received[p][r];

      a_region_bound :
      assert property (@(posedge clk) disable iff (!rst_n) count <= COMB_COUNT_W'(MAX_BURST_BEATS))
      else $error("region %0d of port %0d holds more than a burst", r, p);

      a_region_idle :
      assert property (@(posedge clk) disable iff (!rst_n) !region_busy[p][r] |-> count == '0)
      else $error("free region %0d of port %0d holds beats", r, p);
    end
  end

  a_issue_free :
  assert property (@(posedge clk) disable iff (!rst_n) issue |->
                   !region_busy[issue_port][issue_region])
  else $error("combiner region reserved twice");

  a_free_busy :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |->
                   region_busy[free_port][free_region])
  else $error("combiner freed a region that was not reserved");

  a_order_space :
  assert property (@(posedge clk) disable iff (!rst_n) order_push |-> order_space)
  else $error("combiner request order overflows");

  // Entries are served in turns of whole rows, so the bursts of a row follow each other in
  // the request order, and a marker follows a complete row or a partial row of its own entry.
  logic open_row;
  logic [COMB_ENTRY_W-1:0] open_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_row <= 1'b0;
    end else if (order_push) begin
      open_row <= !order_marker && !order_row_end;
    end
    if (order_push) begin
      open_entry <= order_entry;
    end
  end

  a_row_whole :
  assert property (@(posedge clk) disable iff (!rst_n) order_push && open_row |->
                   order_entry == open_entry)
  else
    $error("combiner request order mixes the rows of entries %0d and %0d", open_entry, order_entry);

  a_row_starts_mstar :
  assert property (@(posedge clk) disable iff (!rst_n) order_push && !open_row &&
                   !order_marker |-> order_mstar)
  else $error("combiner row of entry %0d does not start with its M* read", order_entry);

  // read positions belong to entries taken, and no entry shows more than its 8n rows
  for (genvar e = 0; e < COMB_ENTRIES; e++) begin : g_entry
    a_read_held :
    assert property (@(posedge clk) disable iff (!rst_n) read_held[e] |-> held[e])
    else $error("combiner reads entry %0d, which it does not hold", e);
  end

  a_shown_bound :
  assert property (@(posedge clk) disable iff (!rst_n) present_row |->
                   held[row_owner] && !all_shown[row_owner])
  else $error("combiner presented a row of entry %0d beyond its last", row_owner);

  a_reading_held :
  assert property (@(posedge clk) disable iff (!rst_n) reading_row |-> read_held[read_entry])
  else $error("combiner issues reads for entry %0d without its read position", read_entry);

  // with no entry held, no region stays reserved
  logic any_busy;

  always_comb begin
    any_busy = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      any_busy = any_busy || region_busy[p] != '0;
    end
  end

  a_regions_released :
  assert property (@(posedge clk) disable iff (!rst_n) held == '0 && read_idle && order_empty
                   |-> !any_busy)
  else $error("combiner regions reserved with no entry held");

  // entries taken and not yet closed by their end marker, with their age and length
  logic [COMB_ENTRIES-1:0] marked;
  logic [COMB_ENTRIES-1:0] active;
  logic [COMB_ENTRIES-1:0] long_entry;
  logic [COMB_ENTRIES-1:0] taken_before[COMB_ENTRIES];
  logic [STRIDE_W-1:0] stride[COMB_ENTRIES];
  logic [QTOK_W-1:0] qtok[COMB_ENTRIES];

  assign active = held & ~marked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked <= '0;
      long_entry <= '0;
      for (int e = 0; e < COMB_ENTRIES; e++) begin
        taken_before[e] <= '0;
      end
    end else begin
      for (int e = 0; e < COMB_ENTRIES; e++) begin
        if (start_valid && start_ready && start_entry == COMB_ENTRY_W'(e)) begin
          marked[e] <= 1'b0;
          long_entry[e] <= comb_long(start_qtok, start_count);
          taken_before[e] <= active;
        end else begin
          if (order_push && order_marker && order_entry == COMB_ENTRY_W'(e)) begin
            marked[e] <= 1'b1;
          end
          if (start_valid && start_ready) begin
            taken_before[e][start_entry] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_valid && start_ready) begin
      stride[start_entry] <= STRIDE_W'(start_count) * STRIDE_W'(SCRATCH_ROW_BEATS);
      qtok[start_entry]   <= start_qtok;
    end
  end

  // exactly one end marker per entry, after its last read and before its end
  a_marker_once :
  assert property (@(posedge clk) disable iff (!rst_n) order_push && order_marker |->
                   held[order_entry] && !marked[order_entry])
  else $error("second end marker, or a marker of an entry not taken, for entry %0d", order_entry);

  a_read_before_marker :
  assert property (@(posedge clk) disable iff (!rst_n) order_push && !order_marker |->
                   active[order_entry])
  else $error("combiner read of entry %0d after its end marker", order_entry);

  a_end_marked :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> marked[end_entry])
  else $error("combiner ended entry %0d without its end marker", end_entry);

  // a stopped entry reads nothing and is closed in the next cycle or at the next row start
  a_stop_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) order_push && !order_marker |->
                   !stop[order_entry])
  else $error("combiner read of stopped entry %0d", order_entry);

  a_stop_reading :
  assert property (@(posedge clk) disable iff (!rst_n) reading_row && stop[read_entry] |=>
                   marking && mark_entry == $past(
      read_entry
  ))
  else $error("stopped entry not closed in the cycle after its stop");

  a_stop_between_rows :
  assert property (@(posedge clk) disable iff (!rst_n) choosing && (active & stop) != '0 |=>
                   marking && stop[mark_entry])
  else $error("stopped entry not closed at the row start");

  // long entries are read one at a time in the order taken, the others in turns
  logic [COMB_ENTRIES-1:0] older_long;
  logic [COMB_ENTRIES-1:0] may_turn;

  always_comb begin
    for (int e = 0; e < COMB_ENTRIES; e++) begin
      older_long[e] = (taken_before[e] & active & long_entry) != '0;
      may_turn[e]   = active[e] && !stop[e] && !(long_entry[e] && older_long[e]);
    end
  end

  a_long_alone :
  assert property (@(posedge clk) disable iff (!rst_n) order_push && !order_marker |->
                   !(long_entry[order_entry] && older_long[order_entry]))
  else $error("long entry %0d read while an older long entry is open", order_entry);

  a_turn_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) turn_new |-> may_turn[turn_pick])
  else $error("turn given to entry %0d, which may not take one", turn_pick);

  // a turn reads one entry, at most COMB_TURN_BEATS - 1 data beats and one more row
  logic [COMB_ENTRY_W-1:0] turn_entry;
  int unsigned turn_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_data <= 0;
    end else if (turn_new) begin
      turn_data <= 0;
    end else if (order_push && !order_marker && !order_mstar) begin
      turn_data <= turn_data + int'(order_beats_m1) + 1;
    end
    if (turn_new) begin
      turn_entry <= turn_pick;
    end
  end

  a_turn_entry :
  assert property (@(posedge clk) disable iff (!rst_n) order_push && !order_marker |->
                   order_entry == turn_entry)
  else $error("read of entry %0d in a turn of entry %0d", order_entry, turn_entry);

  a_turn_length :
  assert property (@(posedge clk) disable iff (!rst_n) order_push && !order_marker &&
                   !order_mstar |-> turn_data + int'(order_beats_m1) + 1 <=
                   COMB_TURN_BEATS - 1 + int'(stride[order_entry]))
  else $error("turn of entry %0d read more than %0d data beats", order_entry, turn_data);

  // an entry that may read waits for at most one turn of each other entry
  for (genvar e = 0; e < COMB_ENTRIES; e++) begin : g_wait
    int unsigned passed;

    always_ff @(posedge clk) begin
      if (!rst_n || !may_turn[e] || (turn_new && turn_pick == COMB_ENTRY_W'(e))) begin
        passed <= 0;
      end else if (turn_new) begin
        passed <= passed + 1;
      end
    end

    a_turn_wait :
    assert property (@(posedge clk) disable iff (!rst_n) passed <= COMB_ENTRIES - 1)
    else $error("entry %0d passed over for %0d turns", e, passed);
  end

  // Turns go in order of waiting. Once an entry may take a turn, every other entry takes
  // at most one turn before the entry's own, and an entry that becomes allowed waits for
  // a turn of every entry allowed before it, apart from the entry of the turn in progress.
  logic [COMB_ENTRIES-1:0] may_turn_q;
  logic turn_live;
  logic [COMB_ENTRY_W-1:0] live_entry;
  logic [COMB_ENTRIES-1:0] turned_since[COMB_ENTRIES];
  logic [COMB_ENTRIES-1:0] owed[COMB_ENTRIES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      may_turn_q <= '0;
      turn_live  <= 1'b0;
    end else begin
      may_turn_q <= may_turn;
      if (turn_new) begin
        turn_live <= 1'b1;
      end else if (order_push && order_marker && order_entry == live_entry) begin
        turn_live <= 1'b0;
      end
    end
    if (turn_new) begin
      live_entry <= turn_pick;
    end
  end

  for (genvar e = 0; e < COMB_ENTRIES; e++) begin : g_order
    for (genvar d = 0; d < COMB_ENTRIES; d++) begin : g_other
      if (d != e) begin : g_pair
        always_ff @(posedge clk) begin
          if (!rst_n || !may_turn[e] || (turn_new && turn_pick == COMB_ENTRY_W'(e))) begin
            turned_since[e][d] <= 1'b0;
          end else if (turn_new && turn_pick == COMB_ENTRY_W'(d)) begin
            turned_since[e][d] <= 1'b1;
          end
        end

        // set from the cycle in which entry e becomes allowed, when a turn may already start
        logic owed_now;

        assign owed_now = owed[e][d] || (may_turn[e] && !may_turn_q[e] && may_turn_q[d] &&
                                         may_turn[d] &&
                                         !(turn_live && live_entry == COMB_ENTRY_W'(d)));

        always_ff @(posedge clk) begin
          if (!rst_n || !may_turn[e] || !may_turn[d] ||
              (turn_new && turn_pick == COMB_ENTRY_W'(d))) begin
            owed[e][d] <= 1'b0;
          end else if (owed_now) begin
            owed[e][d] <= 1'b1;
          end
        end

        a_turn_once :
        assert property (@(posedge clk) disable iff (!rst_n)
                         turn_new && turn_pick == COMB_ENTRY_W'(d) && may_turn[e] |->
                         !turned_since[e][d])
        else $error("entry %0d took a second turn while entry %0d waited", d, e);

        a_turn_joined :
        assert property (@(posedge clk) disable iff (!rst_n)
                         turn_new && turn_pick == COMB_ENTRY_W'(e) |-> !owed_now)
        else $error("entry %0d took a turn ahead of entry %0d, allowed before it", e, d);
      end else begin : g_self
        always_ff @(posedge clk) begin
          turned_since[e][d] <= 1'b0;
          owed[e][d] <= 1'b0;
        end
      end
    end
  end

  // an entry ends only once every region of its reads has been freed
  logic [COMB_ENTRY_W-1:0] region_entry[NUM_PORTS][COMB_PORT_BURSTS];
  logic [COMB_ENTRIES-1:0] region_held;

  always_ff @(posedge clk) begin
    if (issue) begin
      region_entry[issue_port][issue_region] <= issue_entry;
    end
  end

  always_comb begin
    region_held = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int r = 0; r < COMB_PORT_BURSTS; r++) begin
        if (region_busy[p][r]) begin
          region_held[region_entry[p][r]] = 1'b1;
        end
      end
    end
  end

  a_end_regions_free :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> !region_held[end_entry])
  else $error("entry %0d ended with a region still reserved", end_entry);

  // at most three bursts of all entries together outstanding on a port
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_outstanding
    int unsigned outstanding;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        outstanding <= 0;
      end else begin
        outstanding <= outstanding + ((ar_valid[p] && ar_ready[p]) ? 1 : 0) -
            ((beat_valid[p] && beat_last[p]) ? 1 : 0);
      end
    end

    a_port_bursts :
    assert property (@(posedge clk) disable iff (!rst_n) outstanding <= COMB_PORT_BURSTS)
    else $error("more than %0d combiner bursts outstanding on port %0d", COMB_PORT_BURSTS, p);
  end

  // one read error report per entry taken
  logic [COMB_ENTRIES-1:0] error_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_taken <= '0;
    end else begin
      for (int e = 0; e < COMB_ENTRIES; e++) begin
        if (start_valid && start_ready && start_entry == COMB_ENTRY_W'(e)) begin
          error_taken[e] <= 1'b0;
        end else if (error_valid && error_ready && error_entry == COMB_ENTRY_W'(e)) begin
          error_taken[e] <= 1'b1;
        end
      end
    end
  end

  a_error_once :
  assert property (@(posedge clk) disable iff (!rst_n) error_valid |-> !error_taken[error_entry])
  else $error("second read error report for entry %0d", error_entry);

  // every entry presents its 8n rows before its end
  int unsigned rows_shown[COMB_ENTRIES];

  always_ff @(posedge clk) begin
    for (int e = 0; e < COMB_ENTRIES; e++) begin
      if (!rst_n || (start_valid && start_ready && start_entry == COMB_ENTRY_W'(e))) begin
        rows_shown[e] <= 0;
      end else if (present_row && row_owner == COMB_ENTRY_W'(e)) begin
        rows_shown[e] <= rows_shown[e] + 1;
      end
    end
  end

  a_end_rows :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |->
                   rows_shown[end_entry] == GROUP_HEADS * int'(qtok[end_entry]))
  else $error("entry %0d ended after %0d rows", end_entry, rows_shown[end_entry]);

  // the first cycle after reset starts with nothing held and no turn open
  logic rst_q;

  always_ff @(posedge clk) begin
    rst_q <= rst_n;
  end

  a_reset_clear :
  assert property (@(posedge clk) rst_n && !rst_q |-> read_held == '0 && read_long == '0 &&
                   order_empty && !any_busy && choosing && turn_closed)
  else $error("combiner state not cleared by reset");

  // rows to normalization
  a_present_free :
  assert property (@(posedge clk) disable iff (!rst_n) row_moved |-> !present_full)
  else $error("combiner row moved over a row still presented");

  logic out_wait_q;
  quarter_t out_meta_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_wait_q <= 1'b0;
    end else begin
      out_wait_q <= out_valid && !out_take;
    end
    out_meta_q <= out_meta;
  end

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_wait_q |->
                   out_valid && out_meta == out_meta_q)
  else $error("combiner quarter withdrawn or changed before it was taken");

  a_out_quarters :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_take &&
                   out_meta.quarter != '1 |=> out_valid)
  else $error("combiner row presented with a gap between its quarters");

endmodule

bind bza_wb_comb bza_wb_comb_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .start_valid(comb.start_valid),
    .start_ready(comb.start_ready),
    .start_entry(comb.start_entry),
    .start_qtok(comb.start_qtok),
    .start_count(comb.start_count),
    .start_scratch(comb.start_scratch),
    .stop(comb.stop),
    .end_valid(comb.end_valid),
    .end_entry(comb.end_entry),
    .error_valid(comb.error_valid),
    .error_ready(comb.error_ready),
    .error_entry(comb.error_entry),
    .error_addr(comb.error_addr),
    .ar_valid(port_ar_valid),
    .ar_ready(ar_ready),
    .ar_id(ar_id),
    .ar_addr(ar_addr),
    .ar_len(ar_len),
    .beat_valid(beat_valid),
    .beat_id(beat_id),
    .beat_last(beat_last),
    .region_busy(u_read.region_busy),
    .issue(u_read.issue),
    .issue_entry(u_read.entry),
    .issue_port(u_read.port),
    .issue_region(u_read.region[u_read.port]),
    .free_valid(free_valid),
    .free_port(free_port),
    .free_region(free_region),
    .received(u_buf.received),
    .order_push(order_push),
    .order_marker(order_item.marker),
    .order_entry(order_item.entry),
    .order_mstar(order_item.mstar),
    .order_beats_m1(order_item.beats_m1),
    .order_row_end(order_item.row_end),
    .order_space(order_space),
    .order_empty(u_buf.order_used == '0),
    .read_idle(u_read.held == '0),
    .read_held(u_read.held),
    .read_long(u_read.held_long),
    .reading_row(u_read.state == u_read.RD_HEADER || u_read.state == u_read.RD_DATA),
    .read_entry(u_read.entry),
    .choosing(u_read.state == u_read.RD_PICK),
    .marking(u_read.state == u_read.RD_MARK),
    .mark_entry(u_read.mark_entry),
    .turn_new(u_read.turn_new),
    .turn_pick(u_read.pick),
    .turn_closed(32'(u_read.turn_beats) >= COMB_TURN_BEATS),
    .present_row(present_row),
    .row_owner(row_owner),
    .all_shown(all_shown),
    .row_moved(row_moved),
    .present_full(present_full),
    .out_valid(out_valid),
    .out_take(out_take),
    .out_meta(out_meta)
);
