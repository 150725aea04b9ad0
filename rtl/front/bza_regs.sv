module bza_regs
  import bza_pkg::*;
  import bza_front_pkg::*;
(
    input logic clk,
    input logic rst_n,

    bza_axil_if.subordinate axil,

    output logic                   enable,
    output logic [     ADDR_W-1:0] desc_base,
    output logic [RING_SIZE_W-1:0] desc_size,
    output logic [ DESC_IDX_W-1:0] desc_prod,
    input  logic [ DESC_IDX_W-1:0] desc_cons,
    output logic [     ADDR_W-1:0] cpl_base,
    output logic [RING_SIZE_W-1:0] cpl_size,
    input  logic [ DESC_IDX_W-1:0] cpl_prod,
    output logic [ DESC_IDX_W-1:0] cpl_cons,
    output cfg_t                   cfg,
    input  logic                   idle,
    output logic                   ring_reset,

    output logic [       IRQ_W-1:0] irq_enable,
    output logic [COAL_COUNT_W-1:0] coal_count,
    output logic [COAL_TIMER_W-1:0] coal_timer,
    input  logic [       IRQ_W-1:0] irq_status,
    output logic [       IRQ_W-1:0] irq_clear,
    output logic                    doorbell_error,

    output logic                  abort_valid,
    output logic [DESC_IDX_W-1:0] abort_index,
    output logic                  err_clear,
    output logic                  seq_clear_valid,
    output logic [     SEQ_W-1:0] seq_clear_seq,
    input  logic [   NUM_SEQ-1:0] seq_failed,

    output logic [JOB_W-1:0] status_job,
    input  logic [     31:0] status_word,

    input logic    [NUM_COUNTERS-1:0][31:0] counters,
    input status_e                          err_code,
    input logic    [  DESC_IDX_W-1:0]       err_desc,
    input logic    [      ADDR_W-1:0]       err_addr
);

  localparam int unsigned WORD_W = AXIL_ADDR_W - 2;
  localparam int unsigned DESC_ALIGN_BITS = 6;
  localparam int unsigned POOL_ALIGN_BITS = PAGE_SHIFT;
  localparam int unsigned PART_LEN_LOW = $clog2(PART_LEN_ALIGN);
  localparam logic [31:0] SOFTMAX_SCALE_RESET = 32'h3DB5_04F3;
  localparam logic [WORD_W-1:0] CNT_WORD = WORD_W'(REG_CNT_BASE >> 2);
  localparam logic [WORD_W-1:0] SEQ_FAILED_WORD = WORD_W'(REG_SEQ_FAILED_BASE >> 2);
  localparam logic [WORD_W-1:0] JOB_STATUS_WORD = WORD_W'(REG_JOB_STATUS_BASE >> 2);

  function automatic logic [WORD_W-1:0] word_of(input logic [AXIL_ADDR_W-1:0] offset);
    return WORD_W'(offset >> 2);
  endfunction

  // register storage
  logic [31:DESC_ALIGN_BITS] desc_base_lo;
  logic [31:0] desc_base_hi;
  logic [31:DESC_ALIGN_BITS] cpl_base_lo;
  logic [31:0] cpl_base_hi;
  logic [LEN_W-1:0] part_len;
  logic [FP32_W-1:0] softmax_scale;
  logic [31:POOL_ALIGN_BITS] pool_base_lo;
  logic [31:0] pool_base_hi;
  logic [31:0] pool_pages;
  logic [31:DESC_ALIGN_BITS] scale_base_lo;
  logic [31:0] scale_base_hi;
  logic [HEAD_W-1:0] kv_heads;

  assign desc_base = {desc_base_hi, desc_base_lo, DESC_ALIGN_BITS'(0)};
  assign cpl_base = {cpl_base_hi, cpl_base_lo, DESC_ALIGN_BITS'(0)};
  assign cfg.part_len = part_len;
  assign cfg.softmax_scale = softmax_scale;
  assign cfg.pool_base = {pool_base_hi, pool_base_lo, POOL_ALIGN_BITS'(0)};
  assign cfg.pool_pages = pool_pages;
  assign cfg.scale_base = {scale_base_hi, scale_base_lo, DESC_ALIGN_BITS'(0)};
  assign cfg.kv_heads = kv_heads;

  // Readies come from rst_n and the holding flags, not from a register of their own, so that
  // an access presented in the first cycle after reset is taken at once.
  logic aw_full;
  logic [WORD_W-1:0] write_word;
  logic w_full;
  logic [AXIL_DATA_W-1:0] w_data;
  logic [AXIL_DATA_W/8-1:0] w_strb;
  logic b_valid;
  logic write_fire;

  assign axil.awready = rst_n & ~aw_full;
  assign axil.wready  = rst_n & ~w_full;
  assign axil.bvalid  = rst_n & b_valid;
  assign axil.bresp   = 2'b00;
  assign write_fire   = aw_full & w_full & (~b_valid | axil.bready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_full <= 1'b0;
      w_full  <= 1'b0;
      b_valid <= 1'b0;
    end else begin
      if (axil.awvalid && axil.awready) begin
        aw_full <= 1'b1;
      end else if (write_fire) begin
        aw_full <= 1'b0;
      end

      if (axil.wvalid && axil.wready) begin
        w_full <= 1'b1;
      end else if (write_fire) begin
        w_full <= 1'b0;
      end

      if (write_fire) begin
        b_valid <= 1'b1;
      end else if (axil.bready) begin
        b_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (axil.awvalid && axil.awready) begin
      write_word <= word_of(axil.awaddr);
    end
    if (axil.wvalid && axil.wready) begin
      w_data <= axil.wdata;
      w_strb <= axil.wstrb;
    end
  end

  // byte strobes
  logic [AXIL_ADDR_W-1:0] write_offset;
  logic [31:0] strobe_mask;
  logic [31:0] write_old;
  logic [31:0] write_value;
  logic [31:0] write_masked;

  always_comb begin
    for (int b = 0; b < AXIL_DATA_W / 8; b++) begin
      strobe_mask[8*b+:8] = {8{w_strb[b]}};
    end
  end

  assign write_offset = {write_word, 2'b00};
  assign write_masked = w_data & strobe_mask;
  assign write_value  = (write_old & ~strobe_mask) | write_masked;

  // current contents of the writable registers
  always_comb begin
    write_old = '0;
    case (write_offset)
      REG_CTRL: write_old = {31'b0, enable};
      REG_DESC_BASE_LO: write_old = {desc_base_lo, DESC_ALIGN_BITS'(0)};
      REG_DESC_BASE_HI: write_old = desc_base_hi;
      REG_DESC_SIZE: write_old = 32'(desc_size);
      REG_DESC_PROD: write_old = 32'(desc_prod);
      REG_CPL_BASE_LO: write_old = {cpl_base_lo, DESC_ALIGN_BITS'(0)};
      REG_CPL_BASE_HI: write_old = cpl_base_hi;
      REG_CPL_SIZE: write_old = 32'(cpl_size);
      REG_CPL_CONS: write_old = 32'(cpl_cons);
      REG_IRQ_ENABLE: write_old = 32'(irq_enable);
      REG_IRQ_COAL_COUNT: write_old = 32'(coal_count);
      REG_IRQ_COAL_TIMER: write_old = 32'(coal_timer);
      REG_PART_LEN: write_old = 32'(part_len);
      REG_SOFTMAX_SCALE: write_old = softmax_scale;
      REG_POOL_BASE_LO: write_old = {pool_base_lo, POOL_ALIGN_BITS'(0)};
      REG_POOL_BASE_HI: write_old = pool_base_hi;
      REG_POOL_PAGES: write_old = pool_pages;
      REG_SCALE_BASE_LO: write_old = {scale_base_lo, DESC_ALIGN_BITS'(0)};
      REG_SCALE_BASE_HI: write_old = scale_base_hi;
      REG_KV_HEADS: write_old = 32'(kv_heads);
      default: write_old = '0;
    endcase
  end

  // write decode
  logic write_ctrl;
  logic write_ring;
  logic write_prod;
  logic write_status;
  logic [DESC_IDX_W-1:0] prod_ahead;
  logic [DESC_IDX_W:0] desc_entries;
  logic ring_size_ok;
  logic part_len_ok;
  logic kv_heads_ok;

  assign write_ctrl = write_fire && write_offset == REG_CTRL;
  assign write_prod = write_fire && write_offset == REG_DESC_PROD;
  assign write_status = write_fire && write_offset == REG_IRQ_STATUS;
  assign write_ring = write_fire && !enable;
  assign prod_ahead = write_value[DESC_IDX_W-1:0] - desc_cons;
  assign desc_entries = (DESC_IDX_W + 1)'(1) << desc_size;
  assign ring_size_ok = write_value >= RING_SIZE_MIN && write_value <= RING_SIZE_MAX;
  assign part_len_ok = write_value >= PART_LEN_ALIGN && write_value <= MAX_CONTEXT &&
      write_value[PART_LEN_LOW-1:0] == '0;
  assign kv_heads_ok = write_value != '0 && write_value[31:HEAD_W] == '0;

  assign ring_reset = write_ctrl && write_value[1] && !enable && idle;
  assign doorbell_error = write_prod && {1'b0, prod_ahead} > desc_entries;
  assign abort_valid = write_fire && write_offset == REG_ABORT;
  assign abort_index = write_masked[DESC_IDX_W-1:0];
  assign err_clear = write_fire && write_offset == REG_ERR_CLEAR;
  assign irq_clear = write_status ? write_masked[IRQ_W-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable <= 1'b0;
      desc_base_lo <= '0;
      desc_base_hi <= '0;
      desc_size <= RING_SIZE_W'(1);
      desc_prod <= '0;
      cpl_base_lo <= '0;
      cpl_base_hi <= '0;
      cpl_size <= RING_SIZE_W'(1);
      cpl_cons <= '0;
      irq_enable <= '0;
      coal_count <= COAL_COUNT_W'(1);
      coal_timer <= '0;
      part_len <= LEN_W'(DEFAULT_PART_LEN);
      softmax_scale <= SOFTMAX_SCALE_RESET;
      pool_base_lo <= '0;
      pool_base_hi <= '0;
      pool_pages <= '0;
      scale_base_lo <= '0;
      scale_base_hi <= '0;
      kv_heads <= HEAD_W'(1);
      seq_clear_valid <= 1'b0;
      seq_clear_seq <= '0;
    end else begin
      seq_clear_valid <= 1'b0;

      if (ring_reset) begin
        desc_prod <= '0;
        cpl_cons  <= '0;
      end

      if (write_fire) begin
        case (write_offset)
          REG_CTRL: enable <= write_value[0];
          REG_DESC_PROD: begin
            if (!doorbell_error) begin
              desc_prod <= write_value[DESC_IDX_W-1:0];
            end
          end
          REG_CPL_CONS: cpl_cons <= write_value[DESC_IDX_W-1:0];
          REG_IRQ_ENABLE: irq_enable <= write_value[IRQ_W-1:0];
          REG_IRQ_COAL_COUNT: coal_count <= write_value[COAL_COUNT_W-1:0];
          REG_IRQ_COAL_TIMER: coal_timer <= write_value[COAL_TIMER_W-1:0];
          REG_PART_LEN: begin
            if (part_len_ok) begin
              part_len <= write_value[LEN_W-1:0];
            end
          end
          REG_SOFTMAX_SCALE: softmax_scale <= write_value;
          REG_POOL_BASE_LO: pool_base_lo <= write_value[31:POOL_ALIGN_BITS];
          REG_POOL_BASE_HI: pool_base_hi <= write_value;
          REG_POOL_PAGES: pool_pages <= write_value;
          REG_SCALE_BASE_LO: scale_base_lo <= write_value[31:DESC_ALIGN_BITS];
          REG_SCALE_BASE_HI: scale_base_hi <= write_value;
          REG_KV_HEADS: begin
            if (kv_heads_ok) begin
              kv_heads <= write_value[HEAD_W-1:0];
            end
          end
          REG_SEQ_CLEAR: begin
            seq_clear_valid <= 1'b1;
            seq_clear_seq   <= write_masked[SEQ_W-1:0];
          end
          default: ;
        endcase
      end

      // ring layout, locked while enabled
      if (write_ring) begin
        case (write_offset)
          REG_DESC_BASE_LO: desc_base_lo <= write_value[31:DESC_ALIGN_BITS];
          REG_DESC_BASE_HI: desc_base_hi <= write_value;
          REG_DESC_SIZE: begin
            if (ring_size_ok) begin
              desc_size <= write_value[RING_SIZE_W-1:0];
            end
          end
          REG_CPL_BASE_LO: cpl_base_lo <= write_value[31:DESC_ALIGN_BITS];
          REG_CPL_BASE_HI: cpl_base_hi <= write_value;
          REG_CPL_SIZE: begin
            if (ring_size_ok) begin
              cpl_size <= write_value[RING_SIZE_W-1:0];
            end
          end
          default: ;
        endcase
      end
    end
  end

  // read channel, address registered before the mux
  logic ar_full;
  logic r_valid;
  logic [AXIL_DATA_W-1:0] r_data;
  logic [WORD_W-1:0] read_word;
  logic [AXIL_ADDR_W-1:0] read_offset;
  logic [31:0] read_value;

  assign axil.arready = rst_n & ~ar_full & ~r_valid;
  assign axil.rvalid  = rst_n & r_valid;
  assign axil.rdata   = r_data;
  assign axil.rresp   = 2'b00;
  assign status_job   = read_word[JOB_W-1:0];
  assign read_offset  = {read_word, 2'b00};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_full <= 1'b0;
      r_valid <= 1'b0;
    end else begin
      if (axil.arvalid && axil.arready) begin
        ar_full <= 1'b1;
      end else if (ar_full) begin
        ar_full <= 1'b0;
      end

      if (ar_full) begin
        r_valid <= 1'b1;
      end else if (axil.rready) begin
        r_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (axil.arvalid && axil.arready) begin
      read_word <= word_of(axil.araddr);
    end
    if (ar_full) begin
      r_data <= read_value;
    end
  end

  always_comb begin
    read_value = '0;
    if (read_word[WORD_W-1:JOB_W] == JOB_STATUS_WORD[WORD_W-1:JOB_W]) begin
      read_value = status_word;
    end else if (read_word[WORD_W-1:3] == SEQ_FAILED_WORD[WORD_W-1:3]) begin
      read_value = seq_failed[32*read_word[2:0]+:32];
    end else if (read_word[WORD_W-1:3] == CNT_WORD[WORD_W-1:3]) begin
      read_value = counters[read_word[2:0]];
    end else begin
      case (read_offset)
        REG_ID: read_value = BLOCK_ID;
        REG_CTRL: read_value = {31'b0, enable};
        REG_STATUS: read_value = {31'b0, idle};
        REG_DESC_BASE_LO: read_value = {desc_base_lo, DESC_ALIGN_BITS'(0)};
        REG_DESC_BASE_HI: read_value = desc_base_hi;
        REG_DESC_SIZE: read_value = 32'(desc_size);
        REG_DESC_PROD: read_value = 32'(desc_prod);
        REG_DESC_CONS: read_value = 32'(desc_cons);
        REG_CPL_BASE_LO: read_value = {cpl_base_lo, DESC_ALIGN_BITS'(0)};
        REG_CPL_BASE_HI: read_value = cpl_base_hi;
        REG_CPL_SIZE: read_value = 32'(cpl_size);
        REG_CPL_PROD: read_value = 32'(cpl_prod);
        REG_CPL_CONS: read_value = 32'(cpl_cons);
        REG_IRQ_STATUS: read_value = 32'(irq_status);
        REG_IRQ_ENABLE: read_value = 32'(irq_enable);
        REG_IRQ_COAL_COUNT: read_value = 32'(coal_count);
        REG_IRQ_COAL_TIMER: read_value = 32'(coal_timer);
        REG_PART_LEN: read_value = 32'(part_len);
        REG_SOFTMAX_SCALE: read_value = softmax_scale;
        REG_POOL_BASE_LO: read_value = {pool_base_lo, POOL_ALIGN_BITS'(0)};
        REG_POOL_BASE_HI: read_value = pool_base_hi;
        REG_POOL_PAGES: read_value = pool_pages;
        REG_SCALE_BASE_LO: read_value = {scale_base_lo, DESC_ALIGN_BITS'(0)};
        REG_SCALE_BASE_HI: read_value = scale_base_hi;
        REG_KV_HEADS: read_value = 32'(kv_heads);
        REG_ERR_CODE: read_value = 32'(err_code);
        REG_ERR_DESC: read_value = 32'(err_desc);
        REG_ERR_ADDR_LO: read_value = err_addr[31:0];
        REG_ERR_ADDR_HI: read_value = err_addr[63:32];
        default: read_value = '0;
      endcase
    end
  end

endmodule
