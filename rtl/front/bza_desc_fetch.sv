module bza_desc_fetch
  import bza_pkg::*;
  import bza_front_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                   enable,
    input  logic [     ADDR_W-1:0] desc_base,
    input  logic [RING_SIZE_W-1:0] desc_size,
    input  logic [ DESC_IDX_W-1:0] desc_prod,
    output logic [ DESC_IDX_W-1:0] desc_cons,
    input  logic                   ring_reset,
    input  cfg_t                   cfg,

    bza_rd_if.requester desc_rd,

    output logic                  alloc_valid,
    output logic [DESC_IDX_W-1:0] alloc_desc,
    input  logic                  alloc_ready,
    input  logic [     JOB_W-1:0] alloc_job,

    input logic [NUM_JOBS-1:0] job_kill,

    output logic             accept_valid,
    output logic [JOB_W-1:0] accept_job,
    output logic [     31:0] accept_tag,
    output logic [SEQ_W-1:0] accept_seq,

    output logic                 finish_valid,
    output logic    [ JOB_W-1:0] finish_job,
    output status_e              finish_status,
    output logic    [      31:0] finish_tag,
    output logic    [ADDR_W-1:0] finish_addr,
    output logic    [ SEQ_W-1:0] finish_seq,

    bza_job_if.source job_out,
    output logic dispatch_valid,
    output logic [JOB_W-1:0] dispatch_job
);

  localparam int unsigned PENDING_W = $clog2(DESC_PENDING);
  localparam int unsigned SLOTS_4K_W = PAGE_4K_SHIFT - DESC_SHIFT;

  logic [DESC_IDX_W-1:0] ring_mask;
  assign ring_mask = DESC_IDX_W'((1 << desc_size) - 1);

  // jobs reserved for descriptors in flight, in index order
  logic [JOB_W-1:0] pending_job[DESC_PENDING];
  logic [PENDING_W:0] pending_head;
  logic [PENDING_W:0] pending_tail;
  logic pending_full;
  logic rsp_fire;

  assign pending_full = (pending_tail - pending_head) == (PENDING_W + 1)'(DESC_PENDING);

  // reservation, one descriptor per cycle
  logic [DESC_IDX_W-1:0] reserve_index;
  logic [DESC_IDX_W-1:0] reserve_slot;
  logic [DESC_IDX_W-1:0] announced;
  logic [DESC_IDX_W-1:0] ahead;
  logic [SLOTS_4K_W-1:0] slot_in_4k;
  logic at_boundary;
  logic [DESC_BURST_W-1:0] open_count;
  logic [ADDR_W-1:0] open_addr;
  logic [JOB_W-1:0] open_job;
  logic req_valid;
  logic close_burst;

  assign reserve_slot = reserve_index & ring_mask;
  assign announced = desc_prod - desc_cons;
  assign ahead = reserve_index - desc_cons;
  assign slot_in_4k = desc_base[PAGE_4K_SHIFT-1:DESC_SHIFT] + reserve_slot[SLOTS_4K_W-1:0];
  assign at_boundary = reserve_slot == '0 || slot_in_4k == '0;

  assign alloc_valid = enable && announced > ahead && alloc_ready && !pending_full && !req_valid &&
      open_count < DESC_BURST_W'(DESC_BURST_MAX) && !(open_count != '0 && at_boundary);
  assign alloc_desc = reserve_index;
  assign close_burst = !req_valid && open_count != '0 && !alloc_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserve_index <= '0;
      open_count <= '0;
      req_valid <= 1'b0;
    end else begin
      if (ring_reset) begin
        reserve_index <= '0;
      end else if (alloc_valid) begin
        reserve_index <= reserve_index + 1'b1;
      end

      if (alloc_valid) begin
        open_count <= open_count + 1'b1;
      end else if (close_burst) begin
        open_count <= '0;
      end

      if (close_burst) begin
        req_valid <= 1'b1;
      end else if (desc_rd.req_ready) begin
        req_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid && open_count == '0) begin
      open_addr <= desc_base + ADDR_W'({reserve_slot, DESC_SHIFT'(0)});
      open_job  <= alloc_job;
    end
    if (close_burst) begin
      desc_rd.req_addr <= open_addr;
      desc_rd.req_beats_m1 <= 5'(open_count - 1'b1);
      desc_rd.req_job <= open_job;
    end
  end

  assign desc_rd.req_valid  = rst_n & req_valid;
  assign desc_rd.req_narrow = 1'b0;
  assign desc_rd.req_check  = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_head <= '0;
      pending_tail <= '0;
    end else begin
      if (alloc_valid) begin
        pending_tail <= pending_tail + 1'b1;
      end
      if (rsp_fire) begin
        pending_head <= pending_head + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      pending_job[pending_tail[PENDING_W-1:0]] <= alloc_job;
    end
  end

  // arriving descriptors, one per beat
  logic v_full;
  logic v_err;
  logic [JOB_W-1:0] v_job;
  logic [DESC_IDX_W-1:0] v_desc;
  logic [ADDR_W-1:0] v_addr;
  logic [SEQ_W-1:0] v_seq;
  logic [HEAD_W-1:0] v_head;
  logic [DF_QTOK_W-1:0] v_qtok;
  logic v_append;
  logic [31:0] v_len;
  logic [31:0] v_tag;
  logic [ADDR_W-1:0] v_table;
  logic [ADDR_W-1:0] v_query;
  logic [ADDR_W-1:0] v_out;
  logic [ADDR_W-1:0] v_scratch;
  logic [ADDR_W-1:0] v_source;
  logic v_advance;
  logic v_leaving;
  logic out_valid;
  logic out_free;
  logic finish_now;

  assign desc_rd.rsp_ready = rst_n & (~v_full | v_leaving);
  assign rsp_fire = desc_rd.rsp_valid & desc_rd.rsp_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      v_full <= 1'b0;
      desc_cons <= '0;
    end else begin
      if (rsp_fire) begin
        v_full <= 1'b1;
      end else if (v_advance) begin
        v_full <= 1'b0;
      end

      if (ring_reset) begin
        desc_cons <= '0;
      end else if (rsp_fire) begin
        desc_cons <= desc_cons + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_fire) begin
      v_err <= desc_rd.rsp_err;
      v_job <= pending_job[pending_head[PENDING_W-1:0]];
      v_desc <= desc_cons;
      v_addr <= desc_base + ADDR_W'({desc_cons & ring_mask, DESC_SHIFT'(0)});
      v_seq <= desc_rd.rsp_data[DF_SEQ+:SEQ_W];
      v_head <= desc_rd.rsp_data[DF_HEAD+:HEAD_W];
      v_qtok <= desc_rd.rsp_data[DF_QTOK+:DF_QTOK_W];
      v_append <= desc_rd.rsp_data[DF_APPEND];
      v_len <= desc_rd.rsp_data[DF_LEN+:32];
      v_tag <= desc_rd.rsp_data[DF_TAG+:32];
      v_table <= desc_rd.rsp_data[DF_TABLE+:ADDR_W];
      v_query <= desc_rd.rsp_data[DF_QUERY+:ADDR_W];
      v_out <= desc_rd.rsp_data[DF_OUT+:ADDR_W];
      v_scratch <= desc_rd.rsp_data[DF_SCRATCH+:ADDR_W];
      v_source <= desc_rd.rsp_data[DF_SOURCE+:ADDR_W];
    end
  end

  // validation against the configuration in force
  logic qtok_bad;
  logic len_bad;
  logic head_bad;
  logic split;
  logic pointer_bad;
  logic scale_bad;
  logic invalid;

  assign qtok_bad = v_qtok == '0 || v_qtok > DF_QTOK_W'(MAX_QTOK);
  assign len_bad = v_len < 32'(v_qtok) || v_len > MAX_CONTEXT;
  assign head_bad = v_head >= cfg.kv_heads;
  assign split = v_len > 32'(cfg.part_len);
  assign pointer_bad = v_table[DESC_SHIFT-1:0] != '0 || v_query[DESC_SHIFT-1:0] != '0 ||
      v_out[DESC_SHIFT-1:0] != '0 || (split && v_scratch[DESC_SHIFT-1:0] != '0) ||
      (v_append && v_source[DESC_SHIFT-1:0] != '0);
  assign scale_bad = cfg.softmax_scale[31] || cfg.softmax_scale[30:23] == '0 ||
      cfg.softmax_scale[30:23] == '1;
  assign invalid = qtok_bad || len_bad || head_bad || pointer_bad || scale_bad;

  // a killed append job is still passed on, because its append fails with it and the
  // scheduler must set the sequence flag ahead of the younger jobs behind it
  assign finish_now = v_full && (v_err || invalid || (job_kill[v_job] && !v_append));
  assign out_free = !out_valid || job_out.ready;
  assign v_advance = v_full && (finish_now || out_free);

  // The next beat is taken only when the stage empties without help from job_out.ready, to
  // keep the scheduler's ready off the combinational path to the read hub.
  assign v_leaving = v_full && (finish_now || !out_valid);

  assign finish_valid = finish_now;
  assign finish_job = v_job;
  assign finish_status = v_err ? ST_READ_ERROR : invalid ? ST_DESC_INVALID : ST_ABORTED;
  assign finish_tag = v_err ? '0 : v_tag;
  assign finish_addr = v_addr;
  assign finish_seq = v_seq;

  assign accept_valid = v_full && !finish_now && out_free;
  assign accept_job = v_job;
  assign accept_tag = v_tag;
  assign accept_seq = v_seq;

  // job to the scheduler
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (accept_valid) begin
      out_valid <= 1'b1;
    end else if (job_out.ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_valid) begin
      job_out.job.job <= v_job;
      job_out.job.desc_index <= v_desc;
      job_out.job.seq <= v_seq;
      job_out.job.kv_head <= v_head;
      job_out.job.qtok <= v_qtok[QTOK_W-1:0];
      job_out.job.append <= v_append;
      job_out.job.len <= v_len[LEN_W-1:0];
      job_out.job.tag <= v_tag;
      job_out.job.table_ptr <= v_table;
      job_out.job.query_ptr <= v_query;
      job_out.job.out_ptr <= v_out;
      job_out.job.scratch_ptr <= v_scratch;
      job_out.job.source_ptr <= v_source;
      job_out.job.cfg <= cfg;
    end
  end

  assign job_out.valid  = rst_n & out_valid;
  assign dispatch_valid = job_out.valid & job_out.ready;
  assign dispatch_job   = job_out.job.job;

endmodule
