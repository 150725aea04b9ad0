module bza_wb_comb_buf
  import bza_pkg::*;
  import bza_wb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_PORTS-1:0] beat_valid,
    input logic [AXI_ID_W-1:0] beat_id[NUM_PORTS],
    input logic [AXI_DATA_W-1:0] beat_data[NUM_PORTS],
    input logic [NUM_PORTS-1:0] beat_err,
    output logic order_space,
    input logic order_push,
    input comb_order_t order_item,
    input logic [COMB_ENTRIES-1:0] stop,
    input logic [COMB_ENTRIES-1:0] error_clear,
    output logic free_valid,
    output logic [PORT_W-1:0] free_port,
    output logic [COMB_REGION_W-1:0] free_region,
    output logic marker_valid,
    output logic [COMB_ENTRY_W-1:0] marker_entry,
    input logic marker_pop,
    input logic row_done,
    output logic row_wait,
    output logic row_flush,
    output logic [COMB_ENTRY_W-1:0] row_entry,
    output logic reading,
    output logic error_valid,
    input logic error_ready,
    output logic [COMB_ENTRY_W-1:0] error_entry,
    output logic [ADDR_W-1:0] error_addr,
    output logic [1:0] out_valid,
    output logic [AXI_DATA_W-1:0] out_data[2],
    output logic out_mstar,
    output logic [RECORD_POS_W-1:0] out_pos[2],
    output logic out_row_end
);

  localparam int unsigned ORDER_W = $clog2(COMB_ORDER_DEPTH);
  localparam int unsigned ORDER_COUNT_W = $clog2(COMB_ORDER_DEPTH + 1);

  // beats from the ports, registered once on the long path from the read ports
  logic [NUM_PORTS-1:0] in_valid;
  logic [COMB_REGION_W-1:0] in_region[NUM_PORTS];
  logic [AXI_DATA_W-1:0] in_data[NUM_PORTS];
  logic [NUM_PORTS-1:0] in_err;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= '0;
    end else begin
      in_valid <= beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (beat_valid[p]) begin
        in_region[p] <= COMB_REGION_W'(beat_id[p] - AXI_ID_W'(COMB_ID_BASE));
        in_data[p] <= beat_data[p];
        in_err[p] <= beat_err[p];
      end
    end
  end

  // beats received and errors seen per region, cleared a cycle after the region is freed
  logic [COMB_COUNT_W-1:0] received[NUM_PORTS][COMB_PORT_BURSTS];
  logic [COMB_PORT_BURSTS-1:0] region_err[NUM_PORTS];
  logic [COMB_PORT_BURSTS-1:0] free_hit[NUM_PORTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        region_err[p] <= '0;
        for (int r = 0; r < COMB_PORT_BURSTS; r++) begin
          received[p][r] <= '0;
        end
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int r = 0; r < COMB_PORT_BURSTS; r++) begin
          if (free_hit[p][r]) begin
            received[p][r]   <= '0;
            region_err[p][r] <= 1'b0;
          end else if (in_valid[p] && in_region[p] == COMB_REGION_W'(r)) begin
            received[p][r] <= received[p][r] + 1'b1;
            if (in_err[p]) begin
              region_err[p][r] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // request order, with the fields of the head burst in registers of their own
  comb_order_t order_q[COMB_ORDER_DEPTH];
  logic [ORDER_W-1:0] order_wr;
  logic [ORDER_W-1:0] order_rd;
  logic [ORDER_COUNT_W-1:0] order_waiting;
  logic [ORDER_COUNT_W-1:0] order_used;
  logic order_pop;
  logic head_load;
  // the address of a burst is read at the head's place only for an error report
  /* verilator lint_off UNUSEDSIGNAL */
  comb_order_t next;
  /* verilator lint_on UNUSEDSIGNAL */

  // The head keeps its port and region also as a one-hot region select, so that no decoded
  // field drives the beat counts of every region through one gate.
  logic head_valid;
  logic head_marker;
  logic [COMB_ENTRY_W-1:0] head_entry;
  logic [PORT_W-1:0] head_port;
  logic [COMB_REGION_W-1:0] head_region;
  logic [COMB_PORT_BURSTS-1:0] head_slot[NUM_PORTS];
  logic [COMB_COUNT_W-1:0] head_beats;
  logic head_mstar;
  logic head_row_end;
  logic [ORDER_W-1:0] head_place;

  assign next = order_q[order_rd];
  assign order_space = order_used != ORDER_COUNT_W'(COMB_ORDER_DEPTH);
  assign head_load = order_waiting != '0 && (!head_valid || order_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_wr <= '0;
      order_rd <= '0;
      order_waiting <= '0;
      order_used <= '0;
    end else begin
      if (order_push) begin
        order_wr <= order_wr == ORDER_W'(COMB_ORDER_DEPTH - 1) ? '0 : order_wr + 1'b1;
      end
      if (head_load) begin
        order_rd <= order_rd == ORDER_W'(COMB_ORDER_DEPTH - 1) ? '0 : order_rd + 1'b1;
      end
      order_waiting <= order_waiting + ORDER_COUNT_W'(order_push) - ORDER_COUNT_W'(head_load);
      order_used <= order_used + ORDER_COUNT_W'(order_push) - ORDER_COUNT_W'(order_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (order_push) begin
      order_q[order_wr] <= order_item;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else if (head_load) begin
      head_valid <= 1'b1;
    end else if (order_pop) begin
      head_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      head_marker <= next.marker;
      head_entry  <= next.entry;
      head_port   <= next.port;
      head_region <= next.region;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int r = 0; r < COMB_PORT_BURSTS; r++) begin
          head_slot[p][r] <= !next.marker && next.port == PORT_W'(p) &&
              next.region == COMB_REGION_W'(r);
        end
      end
      head_beats   <= COMB_COUNT_W'(next.beats_m1) + 1'b1;
      head_mstar   <= next.mstar;
      head_row_end <= next.row_end;
      head_place   <= order_rd;
    end
  end

  // read-out of the head burst, two consecutive beats per cycle where they have arrived
  logic [COMB_COUNT_W-1:0] arrived;
  logic head_err;
  logic [COMB_COUNT_W-1:0] read_index;
  logic [COMB_COUNT_W-1:0] read_next;
  logic [COMB_COUNT_W-1:0] remaining;
  logic head_burst;
  logic head_discard;
  logic err_hold;
  logic [COMB_ENTRIES-1:0] reported;
  logic read_one;
  logic read_two;
  logic read_any;
  logic burst_done;
  logic discard_done;
  logic raise_error;
  logic [RECORD_POS_W-1:0] pos;

  always_comb begin
    arrived  = '0;
    head_err = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int r = 0; r < COMB_PORT_BURSTS; r++) begin
        arrived  = arrived | (head_slot[p][r] ? received[p][r] : '0);
        head_err = head_err || (head_slot[p][r] && region_err[p][r]);
      end
    end
  end

  assign head_burst = head_valid && !head_marker;
  assign head_discard = head_burst && stop[head_entry];

  assign raise_error = head_burst && !head_discard && !err_hold && head_err &&
      !reported[head_entry];
  assign read_any = head_burst && !head_discard && !row_wait && !err_hold && !raise_error &&
      arrived > read_index;
  assign read_two = read_any && arrived > read_next && remaining > COMB_COUNT_W'(1);
  assign read_one = read_any && !read_two;
  assign burst_done = read_any && (remaining == COMB_COUNT_W'(1) ||
      (read_two && remaining == COMB_COUNT_W'(2)));
  assign discard_done = head_discard && !row_wait && arrived == head_beats;

  assign marker_valid = head_valid && head_marker;
  assign marker_entry = head_entry;
  assign order_pop = burst_done || discard_done || (marker_valid && marker_pop);

  // the region is released a cycle after its last beat is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_valid <= 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        free_hit[p] <= '0;
      end
    end else begin
      free_valid <= burst_done || discard_done;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int r = 0; r < COMB_PORT_BURSTS; r++) begin
          free_hit[p][r] <= (burst_done || discard_done) && head_slot[p][r];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    free_port   <= head_port;
    free_region <= head_region;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_index <= '0;
      read_next <= COMB_COUNT_W'(1);
      remaining <= '0;
      row_wait <= 1'b0;
      row_flush <= 1'b0;
      err_hold <= 1'b0;
      reported <= '0;
      pos <= '0;
    end else begin
      if (burst_done || discard_done) begin
        read_index <= '0;
        read_next  <= COMB_COUNT_W'(1);
      end else if (read_two) begin
        read_index <= read_index + COMB_COUNT_W'(2);
        read_next  <= read_next + COMB_COUNT_W'(2);
      end else if (read_one) begin
        read_index <= read_index + COMB_COUNT_W'(1);
        read_next  <= read_next + COMB_COUNT_W'(1);
      end

      if (head_load) begin
        remaining <= COMB_COUNT_W'(next.beats_m1) + 1'b1;
      end else if (read_two) begin
        remaining <= remaining - COMB_COUNT_W'(2);
      end else if (read_one) begin
        remaining <= remaining - COMB_COUNT_W'(1);
      end

      // a row whose last burst is discarded is presented without its merge
      if ((burst_done || discard_done) && head_row_end) begin
        row_wait  <= 1'b1;
        row_flush <= discard_done;
      end else if (row_done) begin
        row_wait <= 1'b0;
      end

      if (raise_error) begin
        err_hold <= 1'b1;
      end else if (error_ready) begin
        err_hold <= 1'b0;
      end

      for (int e = 0; e < COMB_ENTRIES; e++) begin
        if (error_clear[e]) begin
          reported[e] <= 1'b0;
        end else if (raise_error && head_entry == COMB_ENTRY_W'(e)) begin
          reported[e] <= 1'b1;
        end
      end

      if (read_any && head_mstar) begin
        pos <= '0;
      end else if (read_two) begin
        pos <= pos >= RECORD_POS_W'(SCRATCH_ROW_BEATS - 2) ?
            pos - RECORD_POS_W'(SCRATCH_ROW_BEATS - 2) : pos + RECORD_POS_W'(2);
      end else if (read_one) begin
        pos <= pos == RECORD_POS_W'(SCRATCH_ROW_BEATS - 1) ? '0 : pos + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if ((burst_done || discard_done) && head_row_end) begin
      row_entry <= head_entry;
    end
  end

  // the error fields follow the head until a report is raised, and then hold
  always_ff @(posedge clk) begin
    if (!err_hold) begin
      error_entry <= head_entry;
      error_addr  <= order_q[head_place].addr;
    end
  end

  assign error_valid = rst_n && err_hold;

  // even and odd beats of each bank
  logic [AXI_DATA_W-1:0] even_data[NUM_PORTS];
  logic [AXI_DATA_W-1:0] odd_data[NUM_PORTS];
  logic [COMB_PAIR_W-1:0] next_pair;
  logic read_even;
  logic read_odd;

  assign next_pair = read_index[COMB_BEAT_W-1:1] + 1'b1;
  assign read_even = read_any && (!read_index[0] || read_two);
  assign read_odd  = read_any && (read_index[0] || read_two);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_bank
    logic [COMB_PAIR_W-1:0] write_pair;
    logic write_odd;

    assign write_pair = received[p][in_region[p]][COMB_BEAT_W-1:1];
    assign write_odd  = received[p][in_region[p]][0];

    bza_ram_1r1w #(
        .DEPTH(COMB_BANK_DEPTH),
        .WIDTH(AXI_DATA_W)
    ) u_even (
        .clk(clk),
        .wr_en(in_valid[p] && !write_odd),
        .wr_addr({in_region[p], write_pair}),
        .wr_data(in_data[p]),
        .rd_en(read_even && head_port == PORT_W'(p)),
        .rd_addr({head_region, read_index[0] ? next_pair : read_index[COMB_BEAT_W-1:1]}),
        .rd_data(even_data[p])
    );

    bza_ram_1r1w #(
        .DEPTH(COMB_BANK_DEPTH),
        .WIDTH(AXI_DATA_W)
    ) u_odd (
        .clk(clk),
        .wr_en(in_valid[p] && write_odd),
        .wr_addr({in_region[p], write_pair}),
        .wr_data(in_data[p]),
        .rd_en(read_odd && head_port == PORT_W'(p)),
        .rd_addr({head_region, read_index[COMB_BEAT_W-1:1]}),
        .rd_data(odd_data[p])
    );
  end

  // tags follow the read by one cycle, then the data is registered for the merge
  logic [1:0] read_valid;
  logic read_swap;
  logic [PORT_W-1:0] read_port;
  logic read_mstar;
  logic [RECORD_POS_W-1:0] read_pos[2];
  logic read_row_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= '0;
      out_valid  <= '0;
    end else begin
      read_valid <= {read_two, read_any};
      out_valid  <= read_valid;
    end
  end

  assign reading = read_valid != '0;

  always_ff @(posedge clk) begin
    read_swap <= read_index[0];
    read_port <= head_port;
    read_mstar <= head_mstar;
    read_pos[0] <= pos;
    read_pos[1] <= pos == RECORD_POS_W'(SCRATCH_ROW_BEATS - 1) ? '0 : pos + 1'b1;
    read_row_end <= burst_done && head_row_end;
  end

  always_ff @(posedge clk) begin
    out_data[0] <= read_swap ? odd_data[read_port] : even_data[read_port];
    out_data[1] <= read_swap ? even_data[read_port] : odd_data[read_port];
    out_mstar <= read_mstar;
    out_pos <= read_pos;
    out_row_end <= read_row_end;
  end

endmodule
