module bza_append_bypass
  import bza_pkg::*;
  import bza_append_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [BYPASS_JOBS-1:0] slot_valid,
    input append_job_t info[BYPASS_JOBS],
    input logic [BYPASS_JOBS-1:0] v_owed,
    input logic [JOB_W-1:0] owed_job[BYPASS_JOBS],
    input logic take_valid,
    input logic [SLOT_W-1:0] take_slot,

    // quantized quarters
    input logic in_valid,
    input logic [SLOT_W-1:0] in_slot,
    input logic [APPEND_IDX_W-1:0] in_token,
    input logic in_kv,
    input logic [QUARTER_W-1:0] in_quarter,
    input logic [QUARTER_BITS-1:0] in_data,
    input logic in_token_done,
    input logic [FP32_W-1:0] page_k_scale[BYPASS_JOBS][2],
    input logic [FP32_W-1:0] page_v_scale[BYPASS_JOBS][2],

    // one write beat for the write stage
    input logic [SLOT_W-1:0] rd_slot,
    input logic [APPEND_IDX_W-1:0] rd_token,
    input logic rd_kv,
    input logic rd_half,
    output logic [AXI_DATA_W-1:0] rd_data,

    bza_bypass_if.append bypass
);

  logic [QUARTER_BITS-1:0] store[BYPASS_JOBS][MAX_QTOK][2][QUARTERS];
  logic [MAX_QTOK-1:0] token_ready[BYPASS_JOBS];

  always_ff @(posedge clk) begin
    if (in_valid) begin
      store[in_slot][in_token][in_kv][in_quarter] <= in_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < BYPASS_JOBS; slot++) begin
        token_ready[slot] <= '0;
      end
    end else begin
      if (take_valid) begin
        token_ready[take_slot] <= '0;
      end
      if (in_valid && in_token_done) begin
        token_ready[in_slot][in_token] <= 1'b1;
      end
    end
  end

  // lookup by job, on the V side also by the job whose last V is owed after its slot was freed
  logic [BYPASS_JOBS-1:0] k_hit;
  logic [BYPASS_JOBS-1:0] v_hit;
  logic [SLOT_W-1:0] k_slot;
  logic [SLOT_W-1:0] v_slot;

  always_comb begin
    k_slot = '0;
    v_slot = '0;
    for (int slot = 0; slot < BYPASS_JOBS; slot++) begin
      k_hit[slot] = slot_valid[slot] && info[slot].job == bypass.k_job;
      v_hit[slot] = v_owed[slot] ? owed_job[slot] == bypass.v_job :
          slot_valid[slot] && info[slot].job == bypass.v_job;
      if (k_hit[slot]) begin
        k_slot = SLOT_W'(slot);
      end
      if (v_hit[slot]) begin
        v_slot = SLOT_W'(slot);
      end
    end
  end

  logic k_page;

  assign k_page = info[k_slot].two_pages && QTOK_W'(bypass.k_index) >= info[k_slot].count0;
  assign bypass.k_ready = k_hit != '0 && token_ready[k_slot][bypass.k_index];
  assign bypass.k_scale = page_k_scale[k_slot][k_page];
  assign bypass.v_scale = page_v_scale[k_slot][k_page];

  always_comb begin
    for (int quarter = 0; quarter < QUARTERS; quarter++) begin
      bypass.k_data[quarter*QUARTER_BITS+:QUARTER_BITS] = store[k_slot][bypass.k_index][0][quarter];
      bypass.v_data[quarter*QUARTER_BITS+:QUARTER_BITS] = store[v_slot][bypass.v_index][1][quarter];
    end
  end

  assign rd_data = {
    store[rd_slot][rd_token][rd_kv][{rd_half, 1'b1}],
    store[rd_slot][rd_token][rd_kv][{rd_half, 1'b0}]
  };

endmodule
