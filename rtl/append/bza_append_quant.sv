module bza_append_quant
  import bza_pkg::*;
  import bza_append_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // jobs in order, with their source and tail scale
    input logic head_valid,
    input logic [SLOT_W-1:0] head_slot,
    output logic head_pop,
    input append_job_t info[BYPASS_JOBS],
    input logic [BYPASS_JOBS-1:0] failed,
    input logic [BYPASS_JOBS-1:0] source_done,
    input logic [BYPASS_JOBS-1:0] scale_done,
    input logic [FP32_W-1:0] tail_k_scale[BYPASS_JOBS],
    input logic [FP32_W-1:0] tail_v_scale[BYPASS_JOBS],
    input logic [BF16_MAG_W-1:0] amax_k[BYPASS_JOBS],
    input logic [BF16_MAG_W-1:0] amax_v[BYPASS_JOBS],

    // source buffer
    output logic src_rd_en,
    output logic [SRC_RAM_ADDR_W-1:0] src_rd_addr,
    input logic [AXI_DATA_W-1:0] src_rd_data,

    // quantized quarters into the bypass buffer
    output logic out_valid,
    output logic [SLOT_W-1:0] out_slot,
    output logic [APPEND_IDX_W-1:0] out_token,
    output logic out_kv,
    output logic [QUARTER_W-1:0] out_quarter,
    output logic [QUARTER_BITS-1:0] out_data,
    output logic out_token_done,

    // page scales and saturation counts per slot
    output logic [FP32_W-1:0] page_k_scale[BYPASS_JOBS][2],
    output logic [FP32_W-1:0] page_v_scale[BYPASS_JOBS][2],
    output logic [ SAT_W-1:0] saturations [BYPASS_JOBS][4]
);

  localparam int unsigned LANE_DEPTH = 4;

  typedef enum logic [2:0] {
    QS_IDLE,
    QS_OPEN,
    QS_OPEN_RECIP,
    QS_TAIL_RECIP,
    QS_BEATS,
    QS_DRAIN
  } quant_state_e;

  quant_state_e state;
  // a few fields of the job are used here
  /* verilator lint_off UNUSEDSIGNAL */
  append_job_t job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SRC_BEAT_W-1:0] beat;
  logic [SRC_BEAT_W-1:0] last_beat;
  logic [LANE_DEPTH-1:0] pipe_valid;

  assign job = info[head_slot];
  assign last_beat = SRC_BEAT_W'({job.qtok, 3'b0} - 1'b1);

  // dividers, one for K and one for V
  logic div_start;
  logic [23:0] div_num_sig[2];
  logic signed [10:0] div_num_exp[2];
  logic [23:0] div_den_sig[2];
  logic signed [10:0] div_den_exp[2];
  logic div_floor;
  logic [1:0] div_done;
  logic [FP32_W-1:0] div_result[2];
  logic [1:0] div_finished;
  logic div_started;

  for (genvar side = 0; side < 2; side++) begin : g_div
    bza_append_div div (
        .clk(clk),
        .rst_n(rst_n),
        .start(div_start),
        .num_sig(div_num_sig[side]),
        .num_exp(div_num_exp[side]),
        .den_sig(div_den_sig[side]),
        .den_exp(div_den_exp[side]),
        .floor_normal(div_floor),
        .done(div_done[side]),
        .result(div_result[side])
    );
  end

  // operands of the current step
  logic [BF16_MAG_W-1:0] amax[2];
  logic [FP32_W-1:0] open_scale[2];
  logic [FP32_W-1:0] tail_scale[2];
  logic [FP32_W-1:0] open_recip[2];
  logic [FP32_W-1:0] tail_recip[2];
  logic [2:0] subnormal_zeros[2];

  assign amax[0] = amax_k[head_slot];
  assign amax[1] = amax_v[head_slot];
  assign tail_scale[0] = tail_k_scale[head_slot];
  assign tail_scale[1] = tail_v_scale[head_slot];

  always_comb begin
    for (int side = 0; side < 2; side++) begin
      subnormal_zeros[side] = 3'd6;
      for (int bit_index = 0; bit_index < 7; bit_index++) begin
        if (amax[side][bit_index]) begin
          subnormal_zeros[side] = 3'(6 - bit_index);
        end
      end

      div_num_sig[side] = SIG_ONE;
      div_num_exp[side] = EXP_ONE;
      div_den_sig[side] = {1'b1, open_scale[side][22:0]};
      div_den_exp[side] = 11'(open_scale[side][30:23]) - 11'sd150;
      if (state == QS_OPEN) begin
        div_den_sig[side] = SIG_E4M3_MAX;
        div_den_exp[side] = EXP_E4M3_MAX;
        if (amax[side] == '0) begin
          // far below 2^-126, so the result is floored
          div_num_exp[side] = -11'sd600;
        end else if (amax[side][14:7] == '0) begin
          div_num_sig[side] = {amax[side][6:0], 17'b0} << subnormal_zeros[side];
          div_num_exp[side] = -11'sd150 - 11'(subnormal_zeros[side]);
        end else begin
          div_num_sig[side] = {1'b1, amax[side][6:0], 16'b0};
          div_num_exp[side] = 11'(amax[side][14:7]) - 11'sd150;
        end
      end else if (state == QS_TAIL_RECIP) begin
        div_den_sig[side] = {1'b1, tail_scale[side][22:0]};
        div_den_exp[side] = 11'(tail_scale[side][30:23]) - 11'sd150;
      end
    end
  end

  assign div_floor = state == QS_OPEN;
  assign div_start = !div_started && (state == QS_OPEN || state == QS_OPEN_RECIP ||
      state == QS_TAIL_RECIP);

  logic step_done;

  assign step_done = div_started && (div_finished | div_done) == 2'b11;

  logic ready_to_start;

  assign ready_to_start = source_done[head_slot] && (job.opened0 || scale_done[head_slot]);

  // job sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= QS_IDLE;
      div_started <= 1'b0;
      div_finished <= '0;
      beat <= '0;
    end else begin
      if (div_start) begin
        div_started  <= 1'b1;
        div_finished <= '0;
      end else if (step_done) begin
        div_started  <= 1'b0;
        div_finished <= '0;
      end else begin
        div_finished <= div_finished | div_done;
      end

      case (state)
        QS_IDLE: begin
          if (head_valid && !failed[head_slot] && ready_to_start) begin
            state <= job.has_open ? QS_OPEN : QS_TAIL_RECIP;
          end
        end
        QS_OPEN: begin
          if (step_done) begin
            state <= QS_OPEN_RECIP;
          end
        end
        QS_OPEN_RECIP: begin
          if (step_done) begin
            state <= job.opened0 ? QS_BEATS : QS_TAIL_RECIP;
          end
        end
        QS_TAIL_RECIP: begin
          if (step_done) begin
            state <= QS_BEATS;
          end
        end
        QS_BEATS: begin
          beat <= beat + 1'b1;
          if (beat == last_beat) begin
            state <= QS_DRAIN;
            beat  <= '0;
          end
        end
        default: begin
          if (pipe_valid == '0) begin
            state <= QS_IDLE;
          end
        end
      endcase
    end
  end

  assign head_pop = head_valid && ((state == QS_IDLE && failed[head_slot]) ||
      (state == QS_DRAIN && pipe_valid == '0));

  // step results
  always_ff @(posedge clk) begin
    if (step_done) begin
      for (int side = 0; side < 2; side++) begin
        case (state)
          QS_OPEN: open_scale[side] <= div_result[side];
          QS_OPEN_RECIP: open_recip[side] <= div_result[side];
          default: tail_recip[side] <= div_result[side];
        endcase
      end
    end
  end

  // page scales of the job, visible to the bypass and write stages
  always_ff @(posedge clk) begin
    if (state == QS_BEATS && beat == '0) begin
      page_k_scale[head_slot][0] <= job.opened0 ? open_scale[0] : tail_scale[0];
      page_v_scale[head_slot][0] <= job.opened0 ? open_scale[1] : tail_scale[1];
      page_k_scale[head_slot][1] <= open_scale[0];
      page_v_scale[head_slot][1] <= open_scale[1];
    end
  end

  // source beats through the lanes
  logic [APPEND_IDX_W-1:0] beat_token;
  logic beat_page;
  logic beat_kv;
  logic [FP32_W-2:0] beat_recip;

  assign beat_token = beat[SRC_BEAT_W-1:3];
  assign beat_kv = beat[2];
  assign beat_page = job.two_pages && QTOK_W'(beat_token) >= job.count0;
  assign src_rd_en = state == QS_BEATS;
  assign src_rd_addr = {head_slot, beat};

  always_comb begin
    if (beat_page || job.opened0) begin
      beat_recip = open_recip[beat_kv][FP32_W-2:0];
    end else begin
      beat_recip = tail_recip[beat_kv][FP32_W-2:0];
    end
  end

  logic [SLOT_W-1:0] pipe_slot[LANE_DEPTH];
  logic [SRC_BEAT_W-1:0] pipe_beat[LANE_DEPTH];
  logic pipe_page[LANE_DEPTH];
  logic [FP32_W-2:0] lane_recip;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid <= {pipe_valid[LANE_DEPTH-2:0], src_rd_en};
    end
  end

  always_ff @(posedge clk) begin
    pipe_slot[0] <= head_slot;
    pipe_beat[0] <= beat;
    pipe_page[0] <= beat_page;
    lane_recip   <= beat_recip;
    for (int stage = 1; stage < LANE_DEPTH; stage++) begin
      pipe_slot[stage] <= pipe_slot[stage-1];
      pipe_beat[stage] <= pipe_beat[stage-1];
      pipe_page[stage] <= pipe_page[stage-1];
    end
  end

  logic [SRC_LANES-1:0] lane_saturated;

  for (genvar lane = 0; lane < SRC_LANES; lane++) begin : g_lane
    bza_append_lane quant_lane (
        .clk(clk),
        .enable(1'b1),
        .x(src_rd_data[lane*BF16_W+:BF16_W]),
        .recip(lane_recip),
        .y(out_data[lane*FP8_W+:FP8_W]),
        .saturated(lane_saturated[lane])
    );
  end

  localparam int unsigned OUT = LANE_DEPTH - 1;

  assign out_valid = pipe_valid[OUT];
  assign out_slot = pipe_slot[OUT];
  assign out_token = pipe_beat[OUT][SRC_BEAT_W-1:3];
  assign out_kv = pipe_beat[OUT][2];
  assign out_quarter = pipe_beat[OUT][1:0];
  assign out_token_done = pipe_beat[OUT][2:0] == 3'd7;

  // saturation count per written range
  logic [5:0] beat_saturations;

  always_comb begin
    beat_saturations = '0;
    for (int lane = 0; lane < SRC_LANES; lane++) begin
      beat_saturations = beat_saturations + 6'(lane_saturated[lane]);
    end
  end

  logic [1:0] out_range;

  assign out_range = {pipe_page[OUT], out_kv};

  always_ff @(posedge clk) begin
    if (state == QS_IDLE && head_valid && !failed[head_slot] && ready_to_start) begin
      for (int range = 0; range < 4; range++) begin
        saturations[head_slot][range] <= '0;
      end
    end else if (out_valid) begin
      saturations[out_slot][out_range] <= saturations[out_slot][out_range] +
          SAT_W'(beat_saturations);
    end
  end

endmodule
