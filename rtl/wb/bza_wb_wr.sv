module bza_wb_wr
  import bza_pkg::*;
  import bza_wb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic scratch_valid,
    input burst_t scratch_burst,
    output logic scratch_pop,
    input logic [AXI_DATA_W-1:0] scratch_data,
    output logic scratch_data_pop,
    input logic output_valid,
    input burst_t output_burst,
    output logic output_pop,
    input logic [AXI_DATA_W-1:0] output_data,
    output logic output_data_pop,
    output logic lse_space,
    input logic lse_push,
    input lse_entry_t lse_entry,
    input logic [OWNERS-1:0] owner_killed,
    output logic drop_valid,
    output logic [OWNER_W-1:0] drop_owner,
    output logic [BURST_LEN_W-1:0] drop_len,
    output logic ack_valid,
    output logic [OWNER_W-1:0] ack_owner,
    output logic [BURST_LEN_W-1:0] ack_len,
    output logic error_valid,
    output logic [OWNER_W-1:0] error_owner,
    output logic [ADDR_W-1:0] error_addr,
    input logic error_busy,
    bza_axi_wr_if.manager axi
);

  localparam int unsigned SOURCES = 3;
  localparam int unsigned SRC_SCRATCH = 0;
  localparam int unsigned SRC_OUTPUT = 1;
  localparam int unsigned SRC_LSE = 2;
  localparam int unsigned ORDER_DEPTH = 4;
  localparam int unsigned OWNER_PTR_W = $clog2(OWNER_DEPTH);
  localparam int unsigned LSE_PTR_W = $clog2(LSE_ENTRIES);
  localparam logic [AXI_STRB_W-1:0] HALF_STRB = {
    {(AXI_STRB_W / 2) {1'b0}}, {(AXI_STRB_W / 2) {1'b1}}
  };

  typedef struct packed {
    logic [1:0] source;
    logic [BURST_LEN_W-1:0] len;
    logic drop;
    logic half;
    logic entry_last;
    logic lse_beat;
  } order_t;

  typedef struct packed {
    logic [OWNER_W-1:0] owner;
    logic [BURST_LEN_W-1:0] len;
  } owner_t;

  // log-sum-exp entries
  lse_entry_t lse_q[LSE_ENTRIES];
  logic [LSE_PTR_W-1:0] lse_tail;
  logic [LSE_PTR_W-1:0] lse_aw_ptr;
  logic lse_aw_beat;
  logic [LSE_PTR_W-1:0] lse_w_ptr;
  logic [LSE_PTR_W:0] lse_count;
  logic [LSE_PTR_W:0] lse_aw_count;
  logic lse_aw_last;
  logic lse_w_done;
  logic lse_aw_done;

  assign lse_space   = lse_count < (LSE_PTR_W + 1)'(LSE_ENTRIES);
  assign lse_aw_last = BURST_LEN_W'(lse_aw_beat) == lse_beats(lse_q[lse_aw_ptr].qtok) - 1'b1;

  always_ff @(posedge clk) begin
    if (lse_push) begin
      lse_q[lse_tail] <= lse_entry;
    end
  end

  // address arbitration
  logic [SOURCES-1:0] request;
  logic [SOURCES-1:0] grant;
  logic [1:0] last_grant;
  logic order_full;
  logic owner_full;
  logic aw_free;
  logic issue;
  burst_t chosen;
  logic chosen_drop;
  order_t order_in;

  assign request = {lse_aw_count != '0, output_valid, scratch_valid};
  assign aw_free = !axi.awvalid || axi.awready;
  assign issue   = aw_free && !order_full && !owner_full && request != '0;

  always_comb begin
    grant = '0;
    for (int step = 1; step <= SOURCES; step++) begin
      automatic logic [2:0] source = 3'(last_grant) + 3'(step);
      if (source >= 3'(SOURCES)) begin
        source = source - 3'(SOURCES);
      end
      if (request[source[1:0]] && grant == '0) begin
        grant[source[1:0]] = 1'b1;
      end
    end
  end

  always_comb begin
    chosen   = scratch_burst;
    order_in = '0;
    if (grant[SRC_OUTPUT]) begin
      chosen = output_burst;
      order_in.source = 2'(SRC_OUTPUT);
    end else if (grant[SRC_LSE]) begin
      chosen.addr = lse_q[lse_aw_ptr].out_ptr[ADDR_W-1:6] + BEAT_ADDR_W'(LSE_BEAT_OFFSET) +
          BEAT_ADDR_W'(lse_aw_beat);
      chosen.len = BURST_LEN_W'(1);
      chosen.owner = lse_q[lse_aw_ptr].owner;
      order_in.source = 2'(SRC_LSE);
      order_in.half = lse_aw_last && lse_q[lse_aw_ptr].qtok[0];
      order_in.entry_last = lse_aw_last;
      order_in.lse_beat = lse_aw_beat;
    end
    chosen_drop   = owner_killed[chosen.owner];
    order_in.len  = chosen.len;
    order_in.drop = chosen_drop;
  end

  assign scratch_pop = issue && grant[SRC_SCRATCH];
  assign output_pop = issue && grant[SRC_OUTPUT];
  assign lse_aw_done = issue && grant[SRC_LSE] && lse_aw_last;

  assign drop_valid = issue && chosen_drop;
  assign drop_owner = chosen.owner;
  assign drop_len = chosen.len;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_grant  <= '0;
      lse_aw_ptr  <= '0;
      lse_aw_beat <= 1'b0;
    end else if (issue) begin
      for (int source = 0; source < SOURCES; source++) begin
        if (grant[source]) begin
          last_grant <= 2'(source);
        end
      end
      if (grant[SRC_LSE]) begin
        lse_aw_beat <= !lse_aw_last;
        if (lse_aw_last) begin
          lse_aw_ptr <= lse_aw_ptr + 1'b1;
        end
      end
    end
  end

  // address channel
  logic aw_valid;
  logic [BEAT_ADDR_W-1:0] aw_addr;
  logic [BURST_LEN_W-1:0] aw_len;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid <= 1'b0;
    end else if (issue && !chosen_drop) begin
      aw_valid <= 1'b1;
    end else if (axi.awready) begin
      aw_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue && !chosen_drop) begin
      aw_addr <= chosen.addr;
      aw_len  <= chosen.len;
    end
  end

  assign axi.awvalid = rst_n && aw_valid;
  assign axi.awid = WID_RESULT;
  assign axi.awaddr = {aw_addr, 6'd0};
  assign axi.awlen = AXI_LEN_W'(aw_len - 1'b1);
  assign axi.awsize = 3'd6;
  assign axi.awburst = 2'b01;

  // bursts in address order, for the data channel
  order_t order_q[ORDER_DEPTH];
  logic [$clog2(ORDER_DEPTH)-1:0] order_wr;
  logic [$clog2(ORDER_DEPTH)-1:0] order_rd;
  logic [$clog2(ORDER_DEPTH+1)-1:0] order_count;
  logic order_pop;
  order_t order_head;

  assign order_full = order_count == ($clog2(ORDER_DEPTH + 1))'(ORDER_DEPTH);
  assign order_head = order_q[order_rd];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_wr <= '0;
      order_rd <= '0;
      order_count <= '0;
    end else begin
      if (issue) begin
        order_wr <= order_wr + 1'b1;
      end
      if (order_pop) begin
        order_rd <= order_rd + 1'b1;
      end
      order_count <= order_count + ($clog2(
          ORDER_DEPTH + 1
      ))'(issue) - ($clog2(
          ORDER_DEPTH + 1
      ))'(order_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      order_q[order_wr] <= order_in;
    end
  end

  // data channel
  logic w_valid;
  logic [AXI_DATA_W-1:0] w_data;
  logic [AXI_STRB_W-1:0] w_strb;
  logic w_last;
  logic [BURST_LEN_W-1:0] w_beat;
  logic w_free;
  logic w_step;
  logic w_burst_end;
  logic [AXI_DATA_W-1:0] beat_data;

  assign w_free = !axi.wvalid || axi.wready;
  assign w_step = order_count != '0 && (order_head.drop || w_free);
  assign w_burst_end = w_beat == order_head.len - 1'b1;
  assign order_pop = w_step && w_burst_end;
  assign scratch_data_pop = w_step && order_head.source == 2'(SRC_SCRATCH);
  assign output_data_pop = w_step && order_head.source == 2'(SRC_OUTPUT);
  assign lse_w_done = order_pop && order_head.source == 2'(SRC_LSE) && order_head.entry_last;

  always_comb begin
    unique case (order_head.source)
      2'(SRC_SCRATCH): beat_data = scratch_data;
      2'(SRC_OUTPUT): beat_data = output_data;
      default: beat_data = lse_q[lse_w_ptr].words[{order_head.lse_beat, 4'd0}+:16];
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_beat <= '0;
    end else if (w_step) begin
      w_beat <= w_burst_end ? '0 : w_beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_valid <= 1'b0;
    end else if (w_step && !order_head.drop) begin
      w_valid <= 1'b1;
    end else if (axi.wready) begin
      w_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (w_step && !order_head.drop) begin
      w_data <= beat_data;
      w_strb <= order_head.half ? HALF_STRB : '1;
      w_last <= w_burst_end;
    end
  end

  assign axi.wvalid = rst_n && w_valid;
  assign axi.wdata  = w_data;
  assign axi.wstrb  = w_strb;
  assign axi.wlast  = w_last;

  // log-sum-exp entry accounting
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lse_tail <= '0;
      lse_w_ptr <= '0;
      lse_count <= '0;
      lse_aw_count <= '0;
    end else begin
      if (lse_push) begin
        lse_tail <= lse_tail + 1'b1;
      end
      if (lse_w_done) begin
        lse_w_ptr <= lse_w_ptr + 1'b1;
      end
      lse_count <= lse_count + (LSE_PTR_W + 1)'(lse_push) - (LSE_PTR_W + 1)'(lse_w_done);
      lse_aw_count <= lse_aw_count + (LSE_PTR_W + 1)'(lse_push) - (LSE_PTR_W + 1)'(lse_aw_done);
    end
  end

  // owners of issued bursts, in address order
  owner_t owner_q[OWNER_DEPTH];
  logic [BEAT_ADDR_W-1:0] owner_addr_q[OWNER_DEPTH];
  logic [OWNER_PTR_W-1:0] owner_wr;
  logic [OWNER_PTR_W-1:0] owner_rd;
  logic [OWNER_PTR_W:0] owner_count;
  logic owner_push;
  logic response;

  assign owner_push = issue && !chosen_drop;
  assign owner_full = owner_count == (OWNER_PTR_W + 1)'(OWNER_DEPTH);
  assign axi.bready = rst_n && !(axi.bvalid && axi.bresp[1] && error_busy);
  assign response   = axi.bvalid && axi.bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_wr <= '0;
      owner_rd <= '0;
      owner_count <= '0;
    end else begin
      if (owner_push) begin
        owner_wr <= owner_wr + 1'b1;
      end
      if (response) begin
        owner_rd <= owner_rd + 1'b1;
      end
      owner_count <= owner_count + (OWNER_PTR_W + 1)'(owner_push) - (OWNER_PTR_W + 1)'(response);
    end
  end

  always_ff @(posedge clk) begin
    if (owner_push) begin
      owner_q[owner_wr] <= '{owner: chosen.owner, len: chosen.len};
      owner_addr_q[owner_wr] <= chosen.addr;
    end
  end

  assign ack_valid = response;
  assign ack_owner = owner_q[owner_rd].owner;
  assign ack_len = owner_q[owner_rd].len;
  assign error_valid = response && axi.bresp[1];
  assign error_owner = owner_q[owner_rd].owner;
  assign error_addr = {owner_addr_q[owner_rd], 6'd0};

endmodule
