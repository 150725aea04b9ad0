module bza_wb
  import bza_pkg::*;
  import bza_wb_pkg::*;
#(
    parameter int unsigned ROWS = MAX_ROWS
) (
    input logic clk,
    input logic rst_n,
    bza_part_if.sink part,
    bza_drain_if.reader drain,
    bza_comb_rd_if.combiner comb_rd[NUM_PORTS],
    bza_axi_wr_if.manager result_wr,
    bza_retire_if.source retire,
    bza_err_if.source err,
    input logic [NUM_JOBS-1:0] job_kill
);

  typedef struct packed {
    logic [JOB_W-1:0]       job;
    logic [PART_IDX_W-1:0]  index;
    logic [PART_CNT_W-1:0]  count;
    logic                   last;
    logic [QTOK_W-1:0]      qtok;
    logic [ADDR_W-1:0]      out_ptr;
    logic [ADDR_W-1:0]      scratch_ptr;
    logic [BEAT_ADDR_W-1:0] base;
    logic [STRIDE_W-1:0]    stride;
  } entry_t;

  // the partition record and the drain token carry fields for other units, and only the
  // error bit of a write response is read
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = ^{part.part, drain.tok, result_wr.bid, result_wr.bresp[0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // jobs that must not write any more
  logic [NUM_JOBS-1:0] job_failed;
  logic [NUM_JOBS-1:0] job_stopped;

  assign job_stopped = job_kill | job_failed;

  // partition queue, in issue order
  entry_t entries[SLOTS];
  logic [SLOTS-1:0] slot_valid;
  logic [SLOTS-1:0] slot_drained;
  logic [PENDING_W-1:0] slot_pending[SLOTS];
  logic [SLOTS-1:0] slot_killed;
  logic [SLOT_W-1:0] head;
  logic [SLOT_W-1:0] tail;
  logic [SLOT_W-1:0] drain_slot;
  logic [SLOT_W:0] occupancy;
  logic accept;
  logic retire_now;
  logic [BEAT_ADDR_W-1:0] part_base;

  assign part.ready = rst_n && occupancy < (SLOT_W + 1)'(SLOTS);
  assign accept = part.valid && part.ready;

  // the row-0 record of partition p is 17 p beats into the job's scratch, and rows are
  // 17 P beats apart
  assign part_base = part.part.job.scratch_ptr[ADDR_W-1:6] + BEAT_ADDR_W'(record_beats(
      PART_CNT_W'(part.part.index)
  ));

  always_ff @(posedge clk) begin
    if (accept) begin
      entries[tail] <= '{
          job: part.part.job.job,
          index: part.part.index,
          count: part.part.count,
          last: part.part.last,
          qtok: part.part.job.qtok,
          out_ptr: part.part.job.out_ptr,
          scratch_ptr: part.part.job.scratch_ptr,
          base: part_base,
          stride: record_beats(part.part.count)
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      occupancy <= '0;
    end else begin
      if (accept) begin
        tail <= tail + 1'b1;
      end
      if (retire_now) begin
        head <= head + 1'b1;
      end
      occupancy <= occupancy + (SLOT_W + 1)'(accept) - (SLOT_W + 1)'(retire_now);
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_killed[slot] <= job_stopped[entries[slot].job];
    end
  end

  // Slots retire in order. The last partition of a split job goes to the ready list
  // instead, and its retirement is sent when the job leaves the combine.
  logic head_done;
  logic ready_push;
  logic drain_retire;
  logic comb_retire;
  logic comb_retire_allowed;
  logic [JOB_W-1:0] comb_retire_job;

  assign head_done = slot_valid[head] && slot_drained[head] && slot_pending[head] == '0;
  assign retire_now = head_done;
  assign ready_push = retire_now && entries[head].last && entries[head].count > PART_CNT_W'(1);
  assign drain_retire = retire_now && !ready_push;

  logic retire_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_valid <= 1'b0;
    end else begin
      retire_valid <= drain_retire || comb_retire;
    end
  end

  assign retire.valid = rst_n && retire_valid;

  always_ff @(posedge clk) begin
    retire.job <= drain_retire ? entries[head].job : comb_retire_job;
  end

  // drain decisions
  logic free_pulse;
  logic conv_busy;
  logic conv_done;
  logic drain_ready;
  logic drain_skip;
  logic drain_split;
  logic drain_start;
  logic drain_first;

  assign drain_split = entries[drain_slot].count > PART_CNT_W'(1);
  assign drain_ready = drain.valid && !free_pulse && !conv_busy && slot_valid[drain_slot] &&
      !slot_drained[drain_slot];
  assign drain_skip = drain_ready && (drain.kill || job_stopped[entries[drain_slot].job]);
  assign drain_start = drain_ready && !drain_skip;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_pulse <= 1'b0;
      drain_slot <= '0;
    end else begin
      free_pulse <= drain_skip || conv_done;
      if (drain_skip || conv_done) begin
        drain_slot <= drain_slot + 1'b1;
      end
    end
  end

  assign drain.free = rst_n && free_pulse;

  // Row maxima of the split job being drained. A job's partitions reach the drain one
  // after another, so one set serves. An empty row leaves its maximum as it is.
  logic signed [REF_MAX_W-1:0] set_max[MAX_ROWS];
  logic [MAX_ROWS-1:0] set_row_valid;
  logic [JOB_W-1:0] set_job;
  logic max_valid;
  logic max_first;
  logic [ROW_W-1:0] max_row;
  logic max_empty;
  logic signed [REF_MAX_W-1:0] max_value;

  assign drain_first = entries[drain_slot].index == '0 || set_job != entries[drain_slot].job;

  always_ff @(posedge clk) begin
    if (max_valid) begin
      if (max_first) begin
        set_max[max_row] <= max_value;
        set_row_valid[max_row] <= !max_empty;
      end else if (!max_empty && (!set_row_valid[max_row] || max_value > set_max[max_row])) begin
        set_max[max_row] <= max_value;
        set_row_valid[max_row] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set_job <= '0;
    end else if (drain_start && drain_split) begin
      set_job <= entries[drain_slot].job;
    end
  end

  // pending beats and the state of every slot
  logic ack_valid;
  logic [OWNER_W-1:0] ack_owner;
  logic [BURST_LEN_W-1:0] ack_len;
  logic drop_valid;
  logic [OWNER_W-1:0] drop_owner;
  logic [BURST_LEN_W-1:0] drop_len;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        automatic logic [PENDING_W-1:0] pending = slot_pending[slot];
        if (accept && tail == SLOT_W'(slot)) begin
          slot_valid[slot]   <= 1'b1;
          slot_drained[slot] <= 1'b0;
          pending = '0;
        end
        if (retire_now && head == SLOT_W'(slot)) begin
          slot_valid[slot] <= 1'b0;
        end
        if ((drain_skip || conv_done) && drain_slot == SLOT_W'(slot)) begin
          slot_drained[slot] <= 1'b1;
        end
        if (drain_start && drain_slot == SLOT_W'(slot)) begin
          pending = drain_split ? scratch_beats(entries[drain_slot].qtok) :
              output_beats(entries[drain_slot].qtok);
        end
        if (ack_valid && ack_owner == OWNER_W'(slot)) begin
          pending = pending - PENDING_W'(ack_len);
        end
        if (drop_valid && drop_owner == OWNER_W'(slot)) begin
          pending = pending - PENDING_W'(drop_len);
        end
        slot_pending[slot] <= pending;
      end
    end
  end

  // First error of each job. Write errors go first, and a read error of the combiner
  // waits for them in its buffer.
  logic write_error;
  logic [OWNER_W-1:0] write_error_owner;
  logic [ADDR_W-1:0] write_error_addr;
  logic [JOB_W-1:0] write_error_job;
  logic read_error_valid;
  logic read_error;
  logic read_error_ready;
  logic [JOB_W-1:0] read_error_job;
  logic [ADDR_W-1:0] read_error_addr;
  logic [JOB_W-1:0] error_job;
  logic error_held;
  logic [COMB_ENTRIES-1:0] entry_stopped;
  logic [JOB_W-1:0] entry_job[COMB_ENTRIES];

  assign write_error_job = write_error_owner < OWNER_W'(SLOTS) ?
      entries[SLOT_W'(write_error_owner)].job :
      entry_job[COMB_ENTRY_W'(write_error_owner - OWNER_W'(SLOTS))];
  assign read_error_ready = !error_held && !write_error;
  assign read_error = read_error_valid && read_error_ready;
  assign err.valid = rst_n && error_held;
  assign error_job = write_error ? write_error_job : read_error_job;

  // a combine retirement waits while the unit reports an error, so the report comes first
  assign comb_retire_allowed = !drain_retire && !error_held && !write_error && !read_error_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_held <= 1'b0;
      job_failed <= '0;
    end else begin
      if (err.ready) begin
        error_held <= 1'b0;
      end
      if (accept && part.part.index == '0) begin
        job_failed[part.part.job.job] <= 1'b0;
      end
      if ((write_error || read_error) && !job_failed[error_job]) begin
        error_held <= 1'b1;
        job_failed[error_job] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if ((write_error || read_error) && !job_failed[error_job]) begin
      err.job <= error_job;
      err.status <= write_error ? ST_WRITE_ERROR : ST_READ_ERROR;
      err.addr <= write_error ? write_error_addr : read_error_addr;
    end
  end

  // drain reader and conversion
  logic conv_valid;
  logic conv_scratch;
  quarter_t conv_meta;
  logic [BEAT_ADDR_W-1:0] conv_base;
  fp64_t conv_max;
  fp64_t conv_sum;
  fp64_t conv_acc[LANES_PER_BEAT];
  logic conv_take;
  quarter_t start_meta;

  assign start_meta = '{
          owner: OWNER_W'(drain_slot),
          combined: 1'b0,
          row: '0,
          quarter: '0,
          last_row: 1'b0,
          qtok: entries[drain_slot].qtok,
          out_ptr: entries[drain_slot].out_ptr,
          ref_max: '0
      };

  bza_wb_conv #(
      .ROWS(ROWS)
  ) u_conv (
      .clk(clk),
      .rst_n(rst_n),
      .start(drain_start),
      .start_scratch(drain_split),
      .start_first(drain_first),
      .start_meta(start_meta),
      .start_base(entries[drain_slot].base),
      .start_stride(entries[drain_slot].stride),
      .busy(conv_busy),
      .done(conv_done),
      .rd_row(drain.rd_row),
      .rd_quarter(drain.rd_quarter),
      .rd_enable(drain.rd_enable),
      .rd_acc(drain.rd_acc),
      .rd_state(drain.rd_state),
      .max_valid(max_valid),
      .max_first(max_first),
      .max_row(max_row),
      .max_empty(max_empty),
      .max_value(max_value),
      .out_valid(conv_valid),
      .out_scratch(conv_scratch),
      .out_meta(conv_meta),
      .out_base(conv_base),
      .out_max(conv_max),
      .out_sum(conv_sum),
      .out_acc(conv_acc),
      .out_take(conv_take)
  );

  // scratch partials
  logic ser_take;
  logic scratch_space;
  logic scratch_push;
  logic [AXI_DATA_W-1:0] scratch_push_data;
  logic [BEAT_ADDR_W-1:0] scratch_push_addr;
  logic [OWNER_W-1:0] scratch_push_owner;
  logic scratch_push_last;

  // the last partial of a row carries M*, taken from the set after this row's update
  fp64_t conv_job_max;
  logic conv_last_partial;

  assign conv_last_partial = entries[SLOT_W'(conv_meta.owner)].last;
  assign conv_job_max = conv_last_partial ? ref_max_fp64(
      set_max[conv_meta.row], !set_row_valid[conv_meta.row]
  ) : '0;

  bza_wb_ser u_ser (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(conv_valid && conv_scratch),
      .in_owner(conv_meta.owner),
      .in_quarter(conv_meta.quarter),
      .in_base(conv_base),
      .in_max(conv_max),
      .in_sum(conv_sum),
      .in_job_max(conv_job_max),
      .in_acc(conv_acc),
      .in_take(ser_take),
      .push_space(scratch_space),
      .push_valid(scratch_push),
      .push_data(scratch_push_data),
      .push_addr(scratch_push_addr),
      .push_owner(scratch_push_owner),
      .push_last(scratch_push_last)
  );

  logic scratch_burst_valid;
  burst_t scratch_burst;
  logic scratch_burst_pop;
  logic [AXI_DATA_W-1:0] scratch_data;
  logic scratch_data_pop;

  bza_wb_wrq u_scratch_q (
      .clk(clk),
      .rst_n(rst_n),
      .space(scratch_space),
      .push_valid(scratch_push),
      .push_data(scratch_push_data),
      .push_addr(scratch_push_addr),
      .push_owner(scratch_push_owner),
      .push_last(scratch_push_last),
      .burst_valid(scratch_burst_valid),
      .burst(scratch_burst),
      .burst_pop(scratch_burst_pop),
      .data_head(scratch_data),
      .data_pop(scratch_data_pop)
  );

  // ready list, combine queue and combiner
  bza_comb_if comb ();

  logic comb_start;

  assign comb_start = comb.start_valid && comb.start_ready;

  bza_wb_ready u_ready (
      .clk(clk),
      .rst_n(rst_n),
      .job_stopped(job_stopped),
      .push_valid(ready_push),
      .push_job(entries[head].job),
      .push_qtok(entries[head].qtok),
      .push_count(entries[head].count),
      .push_scratch(entries[head].scratch_ptr),
      .push_out(entries[head].out_ptr),
      .comb(comb),
      .ack_valid(ack_valid && ack_owner >= OWNER_W'(SLOTS)),
      .ack_entry(COMB_ENTRY_W'(ack_owner - OWNER_W'(SLOTS))),
      .ack_len(ack_len),
      .drop_valid(drop_valid && drop_owner >= OWNER_W'(SLOTS)),
      .drop_entry(COMB_ENTRY_W'(drop_owner - OWNER_W'(SLOTS))),
      .drop_len(drop_len),
      .entry_stopped(entry_stopped),
      .entry_job(entry_job),
      .read_error_valid(read_error_valid),
      .read_error_job(read_error_job),
      .read_error_addr(read_error_addr),
      .read_error_ready(read_error_ready),
      .retire_allowed(comb_retire_allowed),
      .retire_valid(comb_retire),
      .retire_job(comb_retire_job)
  );

  logic comb_valid;
  quarter_t comb_meta;
  fp64_t comb_sum;
  fp64_t comb_acc[LANES_PER_BEAT];
  logic comb_take;

  bza_wb_comb u_comb (
      .clk(clk),
      .rst_n(rst_n),
      .comb(comb),
      .rd(comb_rd),
      .out_valid(comb_valid),
      .out_meta(comb_meta),
      .out_sum(comb_sum),
      .out_acc(comb_acc),
      .out_take(comb_take)
  );

  // divider input, one whole row from one source at a time
  logic direct_valid;
  logic row_locked;
  logic locked_comb;
  logic prefer_comb;
  logic pick_comb;
  logic pick_valid;
  logic div_enable;
  logic div_take;
  quarter_t pick_meta;

  assign direct_valid = conv_valid && !conv_scratch;

  always_comb begin
    if (row_locked) begin
      pick_comb = locked_comb;
    end else if (direct_valid && comb_valid) begin
      pick_comb = prefer_comb;
    end else begin
      pick_comb = comb_valid;
    end
    pick_valid = pick_comb ? comb_valid : direct_valid;
    pick_meta  = pick_comb ? comb_meta : conv_meta;
  end

  assign div_take  = div_enable && pick_valid;
  assign comb_take = div_take && pick_comb;
  assign conv_take = (div_take && !pick_comb) || ser_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_locked  <= 1'b0;
      locked_comb <= 1'b0;
      prefer_comb <= 1'b0;
    end else if (div_take) begin
      row_locked  <= pick_meta.quarter != '1;
      locked_comb <= pick_comb;
      if (pick_meta.quarter == '0) begin
        prefer_comb <= !pick_comb;
      end
    end
  end

  fp64_t pick_acc[LANES_PER_BEAT];

  assign pick_acc = pick_comb ? comb_acc : conv_acc;

  // division, rounding and log-sum-exp
  logic output_space;
  logic lse_space;
  logic output_push;
  logic [AXI_DATA_W-1:0] output_push_data;
  logic [BEAT_ADDR_W-1:0] output_push_addr;
  logic [OWNER_W-1:0] output_push_owner;
  logic output_push_last;
  logic lse_push;
  lse_entry_t lse_entry;

  bza_wb_div u_div (
      .clk(clk),
      .rst_n(rst_n),
      .out_space(output_space),
      .lse_space(lse_space),
      .enable(div_enable),
      .in_valid(pick_valid),
      .in_meta(pick_meta),
      .in_sum(pick_comb ? comb_sum : conv_sum),
      .in_acc(pick_acc),
      .beat_valid(output_push),
      .beat_data(output_push_data),
      .beat_addr(output_push_addr),
      .beat_owner(output_push_owner),
      .beat_last(output_push_last),
      .lse_push(lse_push),
      .lse_entry(lse_entry)
  );

  logic output_burst_valid;
  burst_t output_burst;
  logic output_burst_pop;
  logic [AXI_DATA_W-1:0] output_data;
  logic output_data_pop;

  bza_wb_wrq u_output_q (
      .clk(clk),
      .rst_n(rst_n),
      .space(output_space),
      .push_valid(output_push),
      .push_data(output_push_data),
      .push_addr(output_push_addr),
      .push_owner(output_push_owner),
      .push_last(output_push_last),
      .burst_valid(output_burst_valid),
      .burst(output_burst),
      .burst_pop(output_burst_pop),
      .data_head(output_data),
      .data_pop(output_data_pop)
  );

  // write channels
  bza_wb_wr u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .scratch_valid(scratch_burst_valid),
      .scratch_burst(scratch_burst),
      .scratch_pop(scratch_burst_pop),
      .scratch_data(scratch_data),
      .scratch_data_pop(scratch_data_pop),
      .output_valid(output_burst_valid),
      .output_burst(output_burst),
      .output_pop(output_burst_pop),
      .output_data(output_data),
      .output_data_pop(output_data_pop),
      .lse_space(lse_space),
      .lse_push(lse_push),
      .lse_entry(lse_entry),
      .owner_killed({entry_stopped, slot_killed}),
      .drop_valid(drop_valid),
      .drop_owner(drop_owner),
      .drop_len(drop_len),
      .ack_valid(ack_valid),
      .ack_owner(ack_owner),
      .ack_len(ack_len),
      .error_valid(write_error),
      .error_owner(write_error_owner),
      .error_addr(write_error_addr),
      .error_busy(error_held),
      .axi(result_wr)
  );

endmodule
