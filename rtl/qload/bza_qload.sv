module bza_qload
  import bza_pkg::*;
#(
    parameter int unsigned ROWS = MAX_ROWS
) (
    input logic clk,
    input logic rst_n,
    bza_part_if.sink part,
    bza_rd_if.requester query_rd,
    bza_query_if.loader query,
    bza_retire_if.source retire,
    bza_err_if.source err,
    input logic [NUM_JOBS-1:0] job_kill
);

  localparam int unsigned ROW_BEATS = Q_ROW_BYTES / BEAT_BYTES;
  localparam int unsigned SET_BEATS = ROWS * ROW_BEATS;
  localparam int unsigned BEAT_IDX_W = $clog2(SET_BEATS);
  localparam int unsigned BEAT_CNT_W = BEAT_IDX_W + 1;
  localparam int unsigned STAGE_SETS = 2;
  localparam int unsigned STAGE_DEPTH = STAGE_SETS * SET_BEATS;
  // Every burst holds one of a port's metadata response regions whatever its length, so Q is
  // read in whole 32-beat bursts. A 32-row set then takes about four regions and not sixteen.
  localparam int unsigned Q_BURST_BEATS =
      (SET_BEATS < MAX_BURST_BEATS) ? SET_BEATS : MAX_BURST_BEATS;
  localparam int unsigned PAGE_4K_BEATS = 4096 / BEAT_BYTES;
  localparam int unsigned PAGE_4K_W = $clog2(PAGE_4K_BEATS);
  localparam int unsigned QUEUE_DEPTH = FETCH_SLOTS;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned PTR_W = QUEUE_W + 1;
  localparam int unsigned ROW_IDX_W = $clog2(ROWS);
  localparam int unsigned BF16_LANES = AXI_DATA_W / BF16_W;

  // partitions in issue order: intake, request, response, copy and retire pointers
  logic [JOB_W-1:0] queue_job[QUEUE_DEPTH];
  logic [ADDR_W-1:0] queue_ptr[QUEUE_DEPTH];
  logic [BEAT_CNT_W-1:0] queue_beats[QUEUE_DEPTH];
  logic [BEAT_CNT_W-1:0] queue_requested[QUEUE_DEPTH];
  factor_t queue_factor[QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] queue_factor_valid;
  logic [QUEUE_DEPTH-1:0] queue_failed;
  logic [QUEUE_DEPTH-1:0] queue_killed;

  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rq_ptr;
  logic [PTR_W-1:0] rs_ptr;
  logic [PTR_W-1:0] cp_ptr;
  logic [PTR_W-1:0] rt_ptr;

  // pointer distances from the retire pointer keep every comparison in order
  logic [PTR_W-1:0] wr_dist;
  logic [PTR_W-1:0] rq_dist;
  logic [PTR_W-1:0] rs_dist;
  logic [PTR_W-1:0] cp_dist;

  assign wr_dist = wr_ptr - rt_ptr;
  assign rq_dist = rq_ptr - rt_ptr;
  assign rs_dist = rs_ptr - rt_ptr;
  assign cp_dist = cp_ptr - rt_ptr;

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      queue_killed[i] = job_kill[queue_job[i]];
    end
  end

  // partition fields that Q loading has no use for
  logic unused_part;
  assign unused_part = ^{part.part.fslot, part.part.index, part.part.count, part.part.first,
                         part.part.tokens, part.part.last};

  // intake
  logic accept;
  logic [BEAT_CNT_W+QTOK_W-1:0] wanted_beats;
  logic [QUEUE_W-1:0] wr_index;

  assign part.ready = wr_dist != PTR_W'(QUEUE_DEPTH);
  assign accept = part.valid && part.ready;
  assign wr_index = wr_ptr[QUEUE_W-1:0];
  assign wanted_beats = (BEAT_CNT_W + QTOK_W)'(part.part.job.qtok) *
      (BEAT_CNT_W + QTOK_W)'(GROUP_HEADS * ROW_BEATS);

  always_ff @(posedge clk) begin
    if (accept) begin
      queue_job[wr_index] <= part.part.job.job;
      queue_ptr[wr_index] <= part.part.job.query_ptr;
      queue_beats[wr_index] <= (wanted_beats > (BEAT_CNT_W + QTOK_W)'(SET_BEATS)) ?
          BEAT_CNT_W'(SET_BEATS) : BEAT_CNT_W'(wanted_beats);
    end
  end

  // pre-scale factor
  logic factor_valid;
  logic [QUEUE_W-1:0] factor_tag;
  factor_t factor_value;

  bza_qload_factor #(
      .TAG_W(QUEUE_W)
  ) u_factor (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (accept),
      .in_tag    (wr_index),
      .scale_exp (part.part.job.cfg.softmax_scale[30:23]),
      .scale_frac(part.part.job.cfg.softmax_scale[22:0]),
      .out_valid (factor_valid),
      .out_tag   (factor_tag),
      .factor    (factor_value)
  );

  always_ff @(posedge clk) begin
    if (factor_valid) begin
      queue_factor[factor_tag] <= factor_value;
    end
  end

  // read requests, at most two partitions ahead of retirement
  logic [QUEUE_W-1:0] rq_index;
  logic rq_active;
  logic [ADDR_W-1:0] rq_addr;
  logic [BEAT_CNT_W-1:0] rq_left;
  logic rq_start;
  logic rq_stop;
  logic request_free;
  logic request_load;
  logic [PAGE_4K_W:0] room_4k;
  logic [BEAT_CNT_W-1:0] burst_beats;
  logic rq_finish;

  assign rq_index = rq_ptr[QUEUE_W-1:0];
  assign rq_start = !rq_active && rq_dist < wr_dist && rq_dist < PTR_W'(STAGE_SETS);
  assign rq_stop = rq_active && (queue_failed[rq_index] || queue_killed[rq_index]);
  assign request_free = !query_rd.req_valid || query_rd.req_ready;
  assign request_load = rq_active && !rq_stop && request_free;

  // a burst never crosses a 4 KB boundary
  assign room_4k = (PAGE_4K_W + 1)'(PAGE_4K_BEATS) - (PAGE_4K_W + 1)'(rq_addr[6+:PAGE_4K_W]);
  always_comb begin
    burst_beats = (rq_left < BEAT_CNT_W'(Q_BURST_BEATS)) ? rq_left : BEAT_CNT_W'(Q_BURST_BEATS);
    if (room_4k < (PAGE_4K_W + 1)'(burst_beats)) begin
      burst_beats = BEAT_CNT_W'(room_4k);
    end
  end
  assign rq_finish = rq_stop || (request_load && burst_beats == rq_left);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rq_active <= 1'b0;
      query_rd.req_valid <= 1'b0;
    end else begin
      if (rq_start) begin
        rq_active <= 1'b1;
      end else if (rq_finish) begin
        rq_active <= 1'b0;
      end
      if (request_free) begin
        query_rd.req_valid <= request_load;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rq_start) begin
      rq_addr <= queue_ptr[rq_index];
      rq_left <= queue_beats[rq_index];
    end else if (request_load) begin
      rq_addr <= rq_addr + ADDR_W'({burst_beats, 6'b0});
      rq_left <= rq_left - burst_beats;
    end
    if (request_load) begin
      query_rd.req_addr <= rq_addr;
      query_rd.req_beats_m1 <= 5'(burst_beats - 1'b1);
      query_rd.req_job <= queue_job[rq_index];
    end
  end

  assign query_rd.req_narrow = 1'b0;
  assign query_rd.req_check  = 1'b0;

  // responses, written to the staging set of their partition
  logic [QUEUE_W-1:0] rs_index;
  logic [BEAT_CNT_W-1:0] rs_count;
  logic [BEAT_CNT_W-1:0] rs_burst;
  logic rs_complete;
  logic err_free;
  logic beat_take;
  logic beat_invalid;
  logic beat_fault;

  assign rs_index = rs_ptr[QUEUE_W-1:0];
  assign rs_complete = rs_dist < rq_dist && rs_count == queue_requested[rs_index];
  assign err_free = !err.valid || err.ready;
  assign query_rd.rsp_ready = !rs_complete && err_free;
  assign beat_take = query_rd.rsp_valid && query_rd.rsp_ready;

  always_comb begin
    beat_invalid = 1'b0;
    for (int lane = 0; lane < BF16_LANES; lane++) begin
      if (&query_rd.rsp_data[lane*BF16_W+7+:8]) begin
        beat_invalid = 1'b1;
      end
    end
  end
  assign beat_fault = beat_take && (query_rd.rsp_err || beat_invalid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rs_count <= '0;
      rs_burst <= '0;
    end else if (rs_complete) begin
      rs_count <= '0;
      rs_burst <= '0;
    end else if (beat_take) begin
      rs_count <= rs_count + 1'b1;
      if (query_rd.rsp_last) begin
        rs_burst <= rs_count + 1'b1;
      end
    end
  end

  // one report per partition, none for a job that is already killed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.valid <= 1'b0;
    end else if (err_free) begin
      err.valid <= beat_fault && !queue_failed[rs_index] && !queue_killed[rs_index];
    end
  end

  always_ff @(posedge clk) begin
    if (beat_fault && err_free) begin
      err.job <= queue_job[rs_index];
      if (query_rd.rsp_err) begin
        err.status <= ST_READ_ERROR;
        err.addr   <= queue_ptr[rs_index] + ADDR_W'({rs_burst, 6'b0});
      end else begin
        err.status <= ST_QUERY_INVALID;
        err.addr   <= '0;
      end
    end
  end

  // copy into the shadow set, then commit
  logic [QUEUE_W-1:0] cp_index;
  logic [BEAT_CNT_W-1:0] copy_count;
  logic cp_pending;
  logic cp_skip;
  logic cp_staged;
  logic cp_arriving;
  logic cp_beat_here;
  logic shadow_open;
  logic copy_read;
  logic commit_now;
  logic write_valid;
  logic [BEAT_IDX_W-1:0] write_beat;
  logic [AXI_DATA_W-1:0] stage_rd_data;

  assign cp_index = cp_ptr[QUEUE_W-1:0];
  assign cp_pending = cp_dist < rq_dist;
  assign cp_skip = queue_failed[cp_index] || queue_killed[cp_index];
  assign cp_staged = cp_dist < rs_dist;

  // The copy follows the responses of its own partition beat by beat, so the shadow set is
  // written while the Q reads are still arriving. A faulty beat is never copied, because the
  // partition's failed flag is set in the same cycle as the count that would admit it.
  assign cp_arriving = cp_dist == rs_dist && copy_count < rs_count;
  assign cp_beat_here = cp_staged || cp_arriving;

  // shadow_free may still be high in the cycle after a commit, so that cycle is skipped
  assign shadow_open = query.shadow_free && !query.commit;

  assign copy_read = cp_pending && !cp_skip && cp_beat_here && shadow_open &&
      copy_count != queue_beats[cp_index];
  assign commit_now = cp_pending && shadow_open && !write_valid && queue_factor_valid[cp_index] &&
      (cp_skip || (cp_staged && copy_count == queue_beats[cp_index]));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_count   <= '0;
      write_valid  <= 1'b0;
      query.commit <= 1'b0;
    end else begin
      write_valid  <= copy_read;
      query.commit <= commit_now;
      if (commit_now) begin
        copy_count <= '0;
      end else if (copy_read) begin
        copy_count <= copy_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (copy_read) begin
      write_beat <= copy_count[BEAT_IDX_W-1:0];
    end
    if (commit_now) begin
      query.factor <= queue_factor[cp_index];
    end
  end

  assign query.wr_valid = write_valid;
  assign query.wr_row = ROW_IDX_W'(write_beat >> QUARTER_W);
  assign query.wr_quarter = write_beat[QUARTER_W-1:0];
  assign query.wr_data = stage_rd_data;

  bza_ram_1r1w #(
      .DEPTH(STAGE_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_stage (
      .clk    (clk),
      .wr_en  (beat_take),
      .wr_addr({rs_ptr[0], rs_count[BEAT_IDX_W-1:0]}),
      .wr_data(query_rd.rsp_data),
      .rd_en  (copy_read),
      .rd_addr({cp_ptr[0], copy_count[BEAT_IDX_W-1:0]}),
      .rd_data(stage_rd_data)
  );

  // retirement once committed and answered
  logic retire_now;

  assign retire_now = cp_dist != '0 && rs_dist != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire.valid <= 1'b0;
    end else begin
      retire.valid <= retire_now;
    end
  end

  always_ff @(posedge clk) begin
    if (retire_now) begin
      retire.job <= queue_job[rt_ptr[QUEUE_W-1:0]];
    end
  end

  // pointers and per-partition flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rq_ptr <= '0;
      rs_ptr <= '0;
      cp_ptr <= '0;
      rt_ptr <= '0;
      queue_factor_valid <= '0;
      queue_failed <= '0;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        queue_requested[i] <= '0;
      end
    end else begin
      if (accept) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (rq_finish) begin
        rq_ptr <= rq_ptr + 1'b1;
      end
      if (rs_complete) begin
        rs_ptr <= rs_ptr + 1'b1;
      end
      if (commit_now) begin
        cp_ptr <= cp_ptr + 1'b1;
      end
      if (retire_now) begin
        rt_ptr <= rt_ptr + 1'b1;
      end
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (accept && wr_index == QUEUE_W'(i)) begin
          queue_factor_valid[i] <= 1'b0;
          queue_failed[i] <= 1'b0;
          queue_requested[i] <= '0;
        end else begin
          if (factor_valid && factor_tag == QUEUE_W'(i)) begin
            queue_factor_valid[i] <= 1'b1;
          end
          if (beat_fault && rs_index == QUEUE_W'(i)) begin
            queue_failed[i] <= 1'b1;
          end
          if (request_load && rq_index == QUEUE_W'(i)) begin
            queue_requested[i] <= queue_requested[i] + burst_beats;
          end
        end
      end
    end
  end

endmodule
