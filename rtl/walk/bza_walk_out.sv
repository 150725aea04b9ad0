module bza_walk_out
  import bza_pkg::*;
  import bza_walk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic  push_valid,
    input pend_t push_entry,

    input logic [FETCH_SLOTS-1:0] slot_ended,
    input logic [FETCH_SLOTS-1:0] slot_killed,
    input logic [JOB_W-1:0] slot_job[FETCH_SLOTS],
    input logic [FSLOT_W-1:0] slot_part_fslot[FETCH_SLOTS],
    input logic [LEN_W-1:0] slot_mask_base[FETCH_SLOTS],
    input logic [QTOK_W-1:0] slot_qtok[FETCH_SLOTS],
    output logic [FETCH_SLOTS-1:0] ended_set,
    output logic [FETCH_SLOTS-1:0] closed_set,
    output logic pop_valid,
    output logic [FSLOT_W-1:0] pop_slot,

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
  logic [FP32_W-1:0] pend_k_scale[PEND_DEPTH];
  logic [FP32_W-1:0] pend_v_scale[PEND_DEPTH];
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] req_ptr;
  logic [PTR_W-1:0] rd_ptr;

  // outstanding scale reads, answered in request order
  logic [PEND_W-1:0] tag_index[PEND_DEPTH];
  logic [LANE_W-1:0] tag_lane[PEND_DEPTH];
  logic [PTR_W-1:0] tag_wr;
  logic [PTR_W-1:0] tag_rd;

  // scale-pair requests
  logic [PEND_W-1:0] req_index;
  logic req_pending;
  logic [FSLOT_W-1:0] req_slot;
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

  // output decision
  logic [PEND_W-1:0] head_index;
  pend_t head;
  logic head_pending;
  logic [FSLOT_W-1:0] head_slot;
  logic head_done;
  logic head_kill;
  logic out_free;
  logic err_free;
  logic drop;
  logic end_kill;
  logic end_fault;
  logic deliver;
  logic [FSLOT_W-1:0] out_slot;

  assign head_index = rd_ptr[PEND_W-1:0];
  assign head = pend[head_index];
  assign head_pending = rd_ptr != req_ptr;
  assign head_slot = head.slot;
  assign head_done = pend_done[head_index];
  assign head_kill = slot_killed[head_slot] || head.status == WS_KILL;
  assign out_free = !blocks.valid || blocks.ready;
  assign err_free = !err.valid || err.ready;

  assign drop = head_pending && slot_ended[head_slot] && head_done;
  assign end_kill = head_pending && !slot_ended[head_slot] && head_kill && out_free;
  assign end_fault = head_pending && !slot_ended[head_slot] && !head_kill && head_done &&
      head.status != WS_OK && out_free && err_free;
  assign deliver = head_pending && !slot_ended[head_slot] && !head_kill && head_done &&
      head.status == WS_OK && out_free;

  // a killed block that still waits for its scale pair is dropped once the pair arrives
  assign pop_valid = drop || deliver || end_fault || (end_kill && head_done);
  assign pop_slot = head_slot;

  always_comb begin
    ended_set  = '0;
    closed_set = '0;
    if (end_kill || end_fault || (deliver && head.last)) begin
      ended_set[head_slot] = 1'b1;
    end
    if (blocks.valid && blocks.ready && blocks.block.last) begin
      closed_set[out_slot] = 1'b1;
    end
  end

  // buffer pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr  <= '0;
      req_ptr <= '0;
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
    end else begin
      if (push_valid) begin
        pend_done[wr_ptr[PEND_W-1:0]] <= push_entry.status != WS_OK;
      end
      if (request_skip) begin
        pend_done[req_index] <= 1'b1;
      end
      if (scale_rd.rsp_valid) begin
        pend_done[rsp_index] <= 1'b1;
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
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocks.valid <= 1'b0;
    end else if (out_free) begin
      blocks.valid <= end_kill || end_fault || deliver;
    end
  end

  always_ff @(posedge clk) begin
    if (out_free && (end_kill || end_fault || deliver)) begin
      out_slot <= head_slot;
      blocks.block.job <= slot_job[head_slot];
      blocks.block.fslot <= slot_part_fslot[head_slot];
      blocks.block.pos <= head.pos;
      blocks.block.offset <= head.offset;
      blocks.block.mask_base <= slot_mask_base[head_slot];
      blocks.block.qtok <= slot_qtok[head_slot];
      blocks.block.last <= head.last || !deliver;
      blocks.block.fault <= !deliver;
      blocks.block.bypass <= deliver && head.bypass;
      if (deliver && head.bypass) begin
        blocks.block.k_addr  <= '0;
        blocks.block.v_addr  <= '0;
        blocks.block.tokens  <= head.tokens;
        blocks.block.k_scale <= '0;
        blocks.block.v_scale <= '0;
      end else if (deliver) begin
        blocks.block.k_addr <= head.k_addr;
        blocks.block.v_addr <= {
          head.k_addr[ADDR_W-1:PAGE_SHIFT] + 1'b1, head.k_addr[PAGE_SHIFT-1:0]
        };
        blocks.block.tokens <= head.tokens;
        blocks.block.k_scale <= pend_k_scale[head_index];
        blocks.block.v_scale <= pend_v_scale[head_index];
      end else begin
        blocks.block.k_addr  <= '0;
        blocks.block.v_addr  <= '0;
        blocks.block.tokens  <= '0;
        blocks.block.k_scale <= '0;
        blocks.block.v_scale <= '0;
      end
    end
  end

  // fault report, once per partition
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.valid <= 1'b0;
    end else if (err_free) begin
      err.valid <= end_fault;
    end
  end

  always_ff @(posedge clk) begin
    if (end_fault) begin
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
