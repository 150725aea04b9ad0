module bza_wb_comb_read
  import bza_pkg::*;
  import bza_wb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start_valid,
    output logic start_ready,
    input logic [COMB_ENTRY_W-1:0] start_entry,
    input logic [QTOK_W-1:0] start_qtok,
    input logic [PART_CNT_W-1:0] start_count,
    // the scratch pointer is 64-byte aligned
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ADDR_W-1:0] start_scratch,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [COMB_ENTRIES-1:0] stop,
    input logic free_valid,
    input logic [PORT_W-1:0] free_port,
    input logic [COMB_REGION_W-1:0] free_region,
    output logic [NUM_PORTS-1:0] ar_valid,
    input logic [NUM_PORTS-1:0] ar_ready,
    output logic [AXI_ID_W-1:0] ar_id[NUM_PORTS],
    output logic [ADDR_W-1:0] ar_addr[NUM_PORTS],
    output logic [AXI_LEN_W-1:0] ar_len[NUM_PORTS],
    input logic order_space,
    output logic order_push,
    output comb_order_t order_item
);

  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned BOUNDARY_BEATS = 4096 / BEAT_BYTES;
  localparam int unsigned ROOM_W = $clog2(BOUNDARY_BEATS + 1);
  localparam int unsigned TURN_W = $clog2(COMB_TURN_BEATS + 1);

  typedef enum logic [2:0] {
    RD_PICK,
    RD_ADDR,
    RD_HEADER,
    RD_DATA,
    RD_MARK
  } read_state_e;

  // read position of every entry taken, kept between its turns
  logic [COMB_ENTRIES-1:0] held;
  logic [COMB_ENTRIES-1:0] held_long;
  logic [COMB_ENTRIES-1:0] taken_before[COMB_ENTRIES];
  logic [ROW_W-1:0] held_row[COMB_ENTRIES];
  logic [ROW_W-1:0] held_last_row[COMB_ENTRIES];
  logic [STRIDE_W-1:0] held_stride[COMB_ENTRIES];
  logic [STRIDE_W-1:0] held_last_record[COMB_ENTRIES];
  logic [BEAT_ADDR_W-1:0] held_row_base[COMB_ENTRIES];

  // the row being read
  read_state_e state;
  logic [COMB_ENTRY_W-1:0] entry;
  logic [COMB_ENTRY_W-1:0] mark_entry;
  logic [ROW_W-1:0] row;
  logic [ROW_W-1:0] last_row;
  logic [STRIDE_W-1:0] stride;
  logic [STRIDE_W-1:0] last_record;
  logic [BEAT_ADDR_W-1:0] row_base;
  logic [BEAT_ADDR_W-1:0] header_addr;
  logic [BEAT_ADDR_W-1:0] addr;
  logic [STRIDE_W-1:0] left;
  logic [TURN_W-1:0] turn_beats;
  logic [COMB_PORT_BURSTS-1:0] region_busy[NUM_PORTS];

  logic start;

  assign start_ready = rst_n && !held[start_entry];
  assign start = start_valid && start_ready;

  // Only the short entries and the oldest long entry may take a turn, so long combines
  // are read one after another.
  logic [COMB_ENTRIES-1:0] long_waits;
  logic [COMB_ENTRIES-1:0] may_turn;
  logic [COMB_ENTRIES-1:0] closing;

  always_comb begin
    for (int e = 0; e < COMB_ENTRIES; e++) begin
      long_waits[e] = held[e] && held_long[e] && (taken_before[e] & held & held_long) != '0;
      may_turn[e]   = held[e] && !stop[e] && !long_waits[e];
    end
  end

  assign closing = held & stop;

  // a stopped entry is closed first, lowest entry first, without a turn
  logic [COMB_ENTRY_W-1:0] close_pick;

  always_comb begin
    close_pick = '0;
    for (int e = COMB_ENTRIES - 1; e >= 0; e--) begin
      if (closing[e]) begin
        close_pick = COMB_ENTRY_W'(e);
      end
    end
  end

  // The entry of the turn keeps it until it has issued COMB_TURN_BEATS beats in it. The
  // turn then passes to the entry that has waited longest among those that may take one,
  // and the entry of the last turn comes last.
  logic turn_given;
  logic turn_kept;
  logic [COMB_ENTRIES-1:0] ahead[COMB_ENTRIES];
  logic [COMB_ENTRIES-1:0] candidates;
  logic [COMB_ENTRY_W-1:0] pick;
  logic pick_found;
  logic turn_new;

  assign turn_kept = may_turn[entry] && turn_beats < TURN_W'(COMB_TURN_BEATS);

  always_comb begin
    candidates = may_turn;
    if (turn_given) begin
      candidates[entry] = 1'b0;
    end
    if (candidates == '0) begin
      candidates = may_turn;
    end
    pick_found = may_turn != '0;
    pick = entry;
    for (int e = 0; e < COMB_ENTRIES; e++) begin
      if (candidates[e] && (ahead[e] & candidates & ~(COMB_ENTRIES'(1) << e)) == '0) begin
        pick = COMB_ENTRY_W'(e);
      end
    end
    if (turn_kept) begin
      pick = entry;
    end
  end

  assign turn_new = state == RD_PICK && closing == '0 && pick_found && !turn_kept;

  // burst size, cut at 32 beats, the end of the row and the 4 KB boundary
  logic [ROOM_W-1:0] room;
  logic [COMB_COUNT_W-1:0] beats;
  logic row_done;

  assign room = ROOM_W'(BOUNDARY_BEATS) - ROOM_W'(addr[$clog2(BOUNDARY_BEATS)-1:0]);

  always_comb begin
    if (state == RD_HEADER) begin
      beats = COMB_COUNT_W'(1);
    end else begin
      beats = COMB_COUNT_W'(MAX_BURST_BEATS);
      if (left < STRIDE_W'(beats)) begin
        beats = COMB_COUNT_W'(left);
      end
      if (ROOM_W'(beats) > room) begin
        beats = COMB_COUNT_W'(room);
      end
    end
  end

  assign row_done = STRIDE_W'(beats) == left;

  // port and region of the next burst
  logic [PORT_W-1:0] next_port;
  logic port_found;
  logic [PORT_W-1:0] port;
  logic [COMB_REGION_W-1:0] region[NUM_PORTS];
  logic [NUM_PORTS-1:0] port_open;
  logic issue;
  logic row_end;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_open
    assign port_open[p] = !ar_valid[p] && !(&region_busy[p]);

    always_comb begin
      region[p] = '0;
      for (int r = COMB_PORT_BURSTS - 1; r >= 0; r--) begin
        if (!region_busy[p][r]) begin
          region[p] = COMB_REGION_W'(r);
        end
      end
    end
  end

  always_comb begin
    port_found = 1'b0;
    port = '0;
    for (int i = NUM_PORTS - 1; i >= 0; i--) begin
      if (port_open[next_port+PORT_W'(i)]) begin
        port_found = 1'b1;
        port = next_port + PORT_W'(i);
      end
    end
  end

  assign issue = (state == RD_HEADER || state == RD_DATA) && !stop[entry] && port_found &&
      order_space;
  assign row_end = issue && state == RD_DATA && row_done;

  // A row is read whole once begun, and an entry other than the one being read is closed
  // only between rows, so every marker follows a complete row or a partial row of its own
  // entry.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= RD_PICK;
      entry <= '0;
    end else begin
      unique case (state)
        RD_PICK: begin
          if (closing != '0) begin
            state <= RD_MARK;
          end else if (pick_found) begin
            entry <= pick;
            state <= RD_ADDR;
          end
        end
        RD_ADDR: begin
          state <= stop[entry] ? RD_MARK : RD_HEADER;
        end
        RD_HEADER, RD_DATA: begin
          if (stop[entry]) begin
            state <= RD_MARK;
          end else if (issue) begin
            if (state == RD_HEADER) begin
              state <= RD_DATA;
            end else if (row_done) begin
              state <= row == last_row ? RD_MARK : RD_PICK;
            end
          end
        end
        default: begin
          if (order_space) begin
            state <= RD_PICK;
          end
        end
      endcase
    end
  end

  // the marker of a closed entry, or of the entry of the turn
  always_ff @(posedge clk) begin
    if (state == RD_PICK) begin
      mark_entry <= close_pick;
    end else if (state != RD_MARK) begin
      mark_entry <= entry;
    end
  end

  logic mark_done;

  assign mark_done = state == RD_MARK && order_space;

  // a count of COMB_TURN_BEATS or more means no turn is open
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_beats <= TURN_W'(COMB_TURN_BEATS);
    end else if (turn_new) begin
      turn_beats <= '0;
    end else if (mark_done && mark_entry == entry) begin
      turn_beats <= TURN_W'(COMB_TURN_BEATS);
    end else if (issue && state == RD_DATA && turn_beats < TURN_W'(COMB_TURN_BEATS)) begin
      turn_beats <= turn_beats + TURN_W'(beats);
    end
  end

  // the entry of the last turn, until its end marker
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_given <= 1'b0;
    end else if (turn_new) begin
      turn_given <= 1'b1;
    end else if (mark_done && mark_entry == entry) begin
      turn_given <= 1'b0;
    end
  end

  // Turn order, with ahead[e][d] set while entry d is ahead of entry e. An entry goes to
  // the back when its turn ends, when it is taken, and in every cycle in which it is a
  // long entry waiting for an older one. A long entry therefore joins the order behind
  // every entry already allowed to read once the long entry before it has ended. When
  // two entries go back in one cycle, the waiting long entry goes behind the one taken
  // and the one taken behind the one whose turn ended.
  localparam int unsigned MOVE_W = 2;

  logic [MOVE_W-1:0] move[COMB_ENTRIES];

  always_comb begin
    for (int e = 0; e < COMB_ENTRIES; e++) begin
      move[e] = '0;
      if (turn_new && turn_given && entry == COMB_ENTRY_W'(e)) begin
        move[e] = MOVE_W'(1);
      end
      if (start && start_entry == COMB_ENTRY_W'(e)) begin
        move[e] = MOVE_W'(2);
      end
      if (long_waits[e]) begin
        move[e] = MOVE_W'(3);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < COMB_ENTRIES; e++) begin
        ahead[e] <= '0;
      end
    end else begin
      for (int e = 0; e < COMB_ENTRIES; e++) begin
        for (int d = 0; d < COMB_ENTRIES; d++) begin
          if (d != e && (move[e] != '0 || move[d] != '0)) begin
            ahead[e][d] <= move[e] > move[d] || (move[e] == move[d] && e > d);
          end
        end
      end
    end
  end

  // read positions, loaded at the start and stored back at the end of every row
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      held_long <= '0;
      for (int e = 0; e < COMB_ENTRIES; e++) begin
        taken_before[e] <= '0;
      end
    end else begin
      for (int e = 0; e < COMB_ENTRIES; e++) begin
        if (start && start_entry == COMB_ENTRY_W'(e)) begin
          held[e] <= 1'b1;
          held_long[e] <= comb_long(start_qtok, start_count);
          taken_before[e] <= held;
        end else begin
          if (mark_done && mark_entry == COMB_ENTRY_W'(e)) begin
            held[e] <= 1'b0;
          end
          if (start) begin
            taken_before[e][start_entry] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < COMB_ENTRIES; e++) begin
      if (start && start_entry == COMB_ENTRY_W'(e)) begin
        held_row[e] <= '0;
        held_last_row[e] <= ROW_W'(GROUP_HEADS * start_qtok - 1);
        held_stride[e] <= STRIDE_W'(start_count) * STRIDE_W'(SCRATCH_ROW_BEATS);
        held_last_record[e] <= (STRIDE_W'(start_count) - 1'b1) * STRIDE_W'(SCRATCH_ROW_BEATS);
        held_row_base[e] <= start_scratch[ADDR_W-1:BEAT_SHIFT];
      end else if (row_end && entry == COMB_ENTRY_W'(e)) begin
        held_row[e] <= row + 1'b1;
        held_row_base[e] <= row_base + BEAT_ADDR_W'(stride);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == RD_PICK) begin
      row <= held_row[pick];
      last_row <= held_last_row[pick];
      stride <= held_stride[pick];
      last_record <= held_last_record[pick];
      row_base <= held_row_base[pick];
    end
    if (state == RD_ADDR) begin
      header_addr <= row_base + BEAT_ADDR_W'(last_record);
      addr <= row_base;
      left <= stride;
    end else if (issue && state == RD_DATA) begin
      addr <= addr + BEAT_ADDR_W'(beats);
      left <= left - STRIDE_W'(beats);
    end
  end

  // the header beat of the row's last record holds M*
  logic [BEAT_ADDR_W-1:0] burst_addr;

  assign burst_addr = state == RD_HEADER ? header_addr : addr;

  // one address register per port, whose region is reserved as it is loaded
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_port <= '0;
      ar_valid  <= '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        region_busy[p] <= '0;
      end
    end else begin
      if (issue) begin
        next_port <= port + 1'b1;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (ar_valid[p] && ar_ready[p]) begin
          ar_valid[p] <= 1'b0;
        end
        if (issue && port == PORT_W'(p)) begin
          ar_valid[p] <= 1'b1;
          region_busy[p][region[p]] <= 1'b1;
        end
        if (free_valid && free_port == PORT_W'(p)) begin
          region_busy[p][free_region] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (issue && port == PORT_W'(p)) begin
        ar_id[p]   <= AXI_ID_W'(COMB_ID_BASE) + AXI_ID_W'(region[p]);
        ar_addr[p] <= {burst_addr, BEAT_SHIFT'(0)};
        ar_len[p]  <= AXI_LEN_W'(beats - 1'b1);
      end
    end
  end

  // request order for the merge, closed by a marker once the entry issues no more
  assign order_push = issue || mark_done;

  always_comb begin
    order_item = '0;
    order_item.marker = state == RD_MARK;
    order_item.entry = state == RD_MARK ? mark_entry : entry;
    order_item.port = port;
    order_item.region = region[port];
    order_item.beats_m1 = COMB_BEAT_W'(beats - 1'b1);
    order_item.mstar = state == RD_HEADER;
    order_item.row_end = state == RD_DATA && row_done;
    order_item.addr = {burst_addr, BEAT_SHIFT'(0)};
  end

endmodule
