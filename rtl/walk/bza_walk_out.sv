module bza_walk_out
  import bza_pkg::*;
  import bza_walk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic  push_valid,
    input pend_t push_entry,

    input logic [WALK_SLOTS-1:0] slot_busy,
    input logic [WALK_SLOTS-1:0] slot_granted,
    input logic [WALK_SLOTS-1:0] slot_ended,
    input logic [WALK_SLOTS-1:0] slot_closed,
    input logic [WALK_SLOTS-1:0] slot_killed,
    input logic [JOB_W-1:0] slot_job[WALK_SLOTS],
    input logic [FSLOT_W-1:0] slot_part_fslot[WALK_SLOTS],
    input logic [LEN_W-1:0] slot_mask_base[WALK_SLOTS],
    input logic [QTOK_W-1:0] slot_qtok[WALK_SLOTS],
    output logic [WALK_SLOTS-1:0] ended_set,
    output logic [WALK_SLOTS-1:0] closed_set,
    output logic pop_valid,
    output logic [WSLOT_W-1:0] pop_slot,

    bza_rd_if.requester scale_rd,
    bza_block_if.source blocks,
    bza_err_if.source   err
);

  localparam int unsigned PTR_W = PEND_W + 1;
  localparam int unsigned PAIR_W = 2 * FP32_W;
  localparam int unsigned LANE_W = $clog2(BEAT_BYTES / 8);

  // positive normal FP32, from its sign and exponent field
  function automatic logic valid_scale(input logic [8:0] sign_exp);
    return !sign_exp[8] && (sign_exp[7:0] != 8'h00) && (sign_exp[7:0] != 8'hFF);
  endfunction

  // pending blocks, in block order
  pend_t pend[PEND_DEPTH];
  logic [PEND_DEPTH-1:0] pend_done;
  logic [PEND_DEPTH-1:0] pend_sent;
  logic [FP32_W-1:0] pend_k_scale[PEND_DEPTH];
  logic [FP32_W-1:0] pend_v_scale[PEND_DEPTH];
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] req_ptr;
  logic [PTR_W-1:0] out_ptr;
  logic [PTR_W-1:0] rd_ptr;

  // outstanding scale reads, answered in request order
  logic [PEND_W-1:0] tag_index[PEND_DEPTH];
  logic [LANE_W-1:0] tag_lane[PEND_DEPTH];
  logic [PTR_W-1:0] tag_wr;
  logic [PTR_W-1:0] tag_rd;

  // scale-pair requests
  logic [PEND_W-1:0] req_index;
  logic req_pending;
  logic [WSLOT_W-1:0] req_slot;
  logic need_read;
  logic request_free;
  logic request_load;
  logic request_skip;

  assign req_index = req_ptr[PEND_W-1:0];
  assign req_pending = req_ptr != wr_ptr;
  assign req_slot = pend[req_index].slot;

  // appended positions take their scales from the bypass buffer
  assign need_read = (pend[req_index].status == WS_OK) && !pend[req_index].bypass &&
      !slot_ended[req_slot] && !slot_killed[req_slot];
  assign request_free = !scale_rd.req_valid || scale_rd.req_ready;
  assign request_load = req_pending && need_read && request_free;
  assign request_skip = req_pending && !need_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale_rd.req_valid <= 1'b0;
    end else if (request_free) begin
      scale_rd.req_valid <= request_load;
    end
  end

  always_ff @(posedge clk) begin
    if (request_load) begin
      scale_rd.req_addr <= pend[req_index].meta_addr;
      scale_rd.req_job  <= slot_job[req_slot];
    end
  end

  assign scale_rd.req_beats_m1 = '0;
  assign scale_rd.req_narrow = 1'b1;
  assign scale_rd.req_check = 1'b1;

  // scale-pair responses
  logic [PEND_W-1:0] rsp_index;
  logic [LANE_W-1:0] rsp_lane;
  logic [PAIR_W-1:0] rsp_pair;
  logic rsp_k_ok;
  logic rsp_v_ok;

  assign scale_rd.rsp_ready = 1'b1;
  assign rsp_index = tag_index[tag_rd[PEND_W-1:0]];
  assign rsp_lane = tag_lane[tag_rd[PEND_W-1:0]];
  assign rsp_pair = scale_rd.rsp_data[rsp_lane*PAIR_W+:PAIR_W];
  assign rsp_k_ok = valid_scale(rsp_pair[FP32_W-1-:9]);
  assign rsp_v_ok = valid_scale(rsp_pair[PAIR_W-1-:9]);

  // early delivery: a translated block goes to the KV issue before its scale pair returns
  logic [PEND_W-1:0] out_index;
  // the table address is read at retirement, the page address at delivery
  /* verilator lint_off UNUSEDSIGNAL */
  pend_t out_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic out_pending;
  logic out_free;
  logic close_due;
  logic deliver;
  logic [WSLOT_W-1:0] out_slot_q;
  logic out_entry_q;
  logic [PEND_W-1:0] out_entry_index_q;
  logic [WSLOT_W-1:0] record_slot_q;
  logic taken;

  assign out_index = out_ptr[PEND_W-1:0];
  assign out_head = pend[out_index];
  assign out_pending = out_ptr != wr_ptr;
  assign out_free = !blocks.valid || blocks.ready;
  assign taken = blocks.valid && blocks.ready;

  // a partition ended by a scale fault after some of its blocks went out still needs its closing
  // record, and nothing of a later partition may pass it
  assign close_due = slot_busy[out_slot_q] && slot_ended[out_slot_q] && !slot_closed[out_slot_q]
      && !(blocks.valid && blocks.block.last && record_slot_q == out_slot_q);

  // a record leaves only once its partition has a fetch slot
  assign deliver = out_pending && out_head.status == WS_OK && slot_granted[out_head.slot] &&
      !slot_ended[out_head.slot] && !slot_killed[out_head.slot] && !close_due && out_free;

  // retirement in block order
  logic [PEND_W-1:0] head_index;
  /* verilator lint_off UNUSEDSIGNAL */
  pend_t head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic head_pending;
  logic [WSLOT_W-1:0] head_slot;
  logic head_done;
  logic head_sent;
  logic head_kill;
  logic head_bad;
  logic at_out;
  logic err_free;
  logic drop;
  logic end_kill;
  logic end_table;
  logic end_fault;
  logic retire_sent;
  logic scale_fault;
  logic close;

  assign head_index = rd_ptr[PEND_W-1:0];
  assign head = pend[head_index];
  assign head_pending = rd_ptr != req_ptr;
  assign head_slot = head.slot;
  assign head_done = pend_done[head_index];
  assign head_sent = pend_sent[head_index];
  assign head_kill = slot_killed[head_slot] || head.status == WS_KILL;
  assign head_bad = head.status != WS_OK;
  assign at_out = rd_ptr == out_ptr;
  assign err_free = !err.valid || err.ready;

  assign retire_sent = head_pending && head_sent && head_done && (!scale_fault || err_free);
  assign scale_fault = head_bad && !slot_ended[head_slot] && !slot_killed[head_slot];

  assign drop = at_out && head_pending && !head_sent && slot_ended[head_slot] && head_done;
  assign end_kill = at_out && head_pending && !head_sent && slot_granted[head_slot] &&
      !slot_ended[head_slot] && head_kill && !close_due && out_free;
  assign end_table = at_out && head_pending && !head_sent && slot_granted[head_slot] &&
      !slot_ended[head_slot] && !head_kill && head_done && head_bad && !close_due && out_free &&
      err_free;
  assign close = close_due && out_free;
  assign end_fault = end_table || close;

  // a killed block that still waits for its scale pair is dropped once the pair arrives
  assign pop_valid = drop || (end_kill && head_done) || end_table || retire_sent;
  assign pop_slot = head_slot;

  always_comb begin
    ended_set  = '0;
    closed_set = '0;
    if (end_kill || end_table || (retire_sent && scale_fault)) begin
      ended_set[head_slot] = 1'b1;
    end
    if (taken && blocks.block.last) begin
      closed_set[record_slot_q] = 1'b1;
    end
  end

  // buffer pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr  <= '0;
      req_ptr <= '0;
      out_ptr <= '0;
      rd_ptr  <= '0;
      tag_wr  <= '0;
      tag_rd  <= '0;
    end else begin
      if (push_valid) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (request_load || request_skip) begin
        req_ptr <= req_ptr + 1'b1;
      end
      if (deliver || (pop_valid && at_out)) begin
        out_ptr <= out_ptr + 1'b1;
      end
      if (pop_valid) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      if (request_load) begin
        tag_wr <= tag_wr + 1'b1;
      end
      if (scale_rd.rsp_valid) begin
        tag_rd <= tag_rd + 1'b1;
      end
    end
  end

  // buffer contents
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_done <= '0;
      pend_sent <= '0;
    end else begin
      if (push_valid) begin
        pend_done[wr_ptr[PEND_W-1:0]] <= push_entry.status != WS_OK;
        pend_sent[wr_ptr[PEND_W-1:0]] <= 1'b0;
      end
      if (request_skip) begin
        pend_done[req_index] <= 1'b1;
      end
      if (scale_rd.rsp_valid) begin
        pend_done[rsp_index] <= 1'b1;
      end
      if (taken && out_entry_q) begin
        pend_sent[out_entry_index_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid) begin
      pend[wr_ptr[PEND_W-1:0]] <= push_entry;
    end
    if (request_load) begin
      tag_index[tag_wr[PEND_W-1:0]] <= req_index;
      tag_lane[tag_wr[PEND_W-1:0]]  <= pend[req_index].meta_addr[3+:LANE_W];
    end
    if (scale_rd.rsp_valid) begin
      pend_k_scale[rsp_index] <= rsp_pair[0+:FP32_W];
      pend_v_scale[rsp_index] <= rsp_pair[FP32_W+:FP32_W];
      if (scale_rd.rsp_err) begin
        pend[rsp_index].status <= WS_READ;
      end else if (!rsp_k_ok) begin
        pend[rsp_index].status <= WS_SCALE;
      end else if (!rsp_v_ok) begin
        pend[rsp_index].status <= WS_SCALE;
        pend[rsp_index].meta_addr[2] <= 1'b1;
      end
    end
  end

  // block records
  logic load;
  logic [WSLOT_W-1:0] load_slot;

  assign load = deliver || end_kill || end_fault;
  assign load_slot = close ? out_slot_q : deliver ? out_head.slot : head_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocks.valid <= 1'b0;
      out_slot_q   <= '0;
      out_entry_q  <= 1'b0;
    end else begin
      if (out_free) begin
        blocks.valid <= end_kill || end_fault || deliver;
        out_entry_q  <= deliver;
      end
      if (load && (end_kill || end_fault || out_head.last)) begin
        out_slot_q <= out_slot_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      record_slot_q <= load_slot;
      out_entry_index_q <= out_index;
      blocks.block.job <= slot_job[load_slot];
      blocks.block.fslot <= slot_part_fslot[load_slot];
      blocks.block.mask_base <= slot_mask_base[load_slot];
      blocks.block.qtok <= slot_qtok[load_slot];
      blocks.block.last <= !deliver || out_head.last;
      blocks.block.fault <= !deliver;
      blocks.block.bypass <= deliver && out_head.bypass;
      if (deliver && !out_head.bypass) begin
        blocks.block.k_addr <= out_head.k_addr;
        blocks.block.v_addr <= {
          out_head.k_addr[ADDR_W-1:PAGE_SHIFT] + 1'b1, out_head.k_addr[PAGE_SHIFT-1:0]
        };
      end else begin
        blocks.block.k_addr <= '0;
        blocks.block.v_addr <= '0;
      end
      if (deliver) begin
        blocks.block.pos <= out_head.pos;
        blocks.block.offset <= out_head.offset;
        blocks.block.tokens <= out_head.tokens;
      end else begin
        blocks.block.pos <= close ? '0 : head.pos;
        blocks.block.offset <= close ? '0 : head.offset;
        blocks.block.tokens <= '0;
      end
    end
  end

  // scale pairs follow their records in record order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocks.scale_valid <= 1'b0;
    end else begin
      blocks.scale_valid <= retire_sent && !head.bypass;
    end
  end

  always_ff @(posedge clk) begin
    if (retire_sent) begin
      blocks.k_scale   <= pend_k_scale[head_index];
      blocks.v_scale   <= pend_v_scale[head_index];
      blocks.scale_bad <= head_bad;
    end
  end

  // fault report, once per partition
  logic report;

  assign report = end_table || (retire_sent && scale_fault);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.valid <= 1'b0;
    end else if (err_free) begin
      err.valid <= report;
    end
  end

  always_ff @(posedge clk) begin
    if (report) begin
      err.job  <= slot_job[head_slot];
      err.addr <= head.meta_addr;
      case (head.status)
        WS_TABLE: err.status <= ST_TABLE_FAULT;
        WS_SCALE: err.status <= ST_SCALE_FAULT;
        default:  err.status <= ST_READ_ERROR;
      endcase
    end
  end

endmodule
