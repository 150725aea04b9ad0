module bza_wr_arb_chk
  import bza_pkg::*;
#(
    parameter int unsigned N = NUM_WRITERS
) (
    input logic clk,
    input logic rst_n,
    input logic aw_valid,
    input logic aw_ready,
    input logic [AXI_ID_W-1:0] aw_id,
    input logic [ADDR_W-1:0] aw_addr,
    input logic [AXI_LEN_W-1:0] aw_len,
    input logic w_valid,
    input logic w_ready,
    input logic [AXI_DATA_W-1:0] w_data,
    input logic [AXI_STRB_W-1:0] w_strb,
    input logic w_last,
    input logic b_valid,
    input logic b_ready,
    input logic [N-1:0] b_match,
    input logic [N-1:0] aw_grant,
    input logic [N-1:0] id_known,
    input logic [AXI_ID_W-1:0] writer_id[N],
    input logic [AXI_ID_W-1:0] known_id[N],
    input logic [N-1:0] writer_aw_valid,
    input logic [ADDR_W-1:0] writer_addr[N],
    input logic [AXI_LEN_W-1:0] writer_len[N],
    input logic [N-1:0] writer_w_valid,
    input logic [AXI_DATA_W-1:0] writer_w_data[N],
    input logic [AXI_STRB_W-1:0] writer_w_strb[N],
    input logic [N-1:0] writer_w_ready,
    input logic [N-1:0] writer_w_last
);

  localparam int unsigned BURSTS = 16;

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !aw_valid && !w_valid && !b_ready)
  else $error("write arbiter handshake active in reset");

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid && !aw_ready |=>
                   aw_valid && $stable(
      aw_id
  ) && $stable(
      aw_addr
  ) && $stable(
      aw_len
  ))
  else $error("write arbiter address changed before awready");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && !w_ready |=> w_valid && $stable(
      w_data
  ) && $stable(
      w_last
  ))
  else $error("write arbiter data changed before wready");

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(aw_grant))
  else $error("write arbiter granted two writers");

  a_response_owner :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> $onehot(b_match))
  else $error("write response ID matches no writer or several");

  for (genvar index = 0; index < N; index++) begin : g_writer
    a_fixed_id :
    assert property (@(posedge clk) disable iff (!rst_n) aw_grant[index] && id_known[index] |->
                     writer_id[index] == known_id[index])
    else $error("writer changed its AWID");
  end

  // W beats of each burst match the length of the address in order
  logic [AXI_LEN_W-1:0] lengths[BURSTS];
  logic [$clog2(BURSTS)-1:0] length_wr;
  logic [$clog2(BURSTS)-1:0] length_rd;
  logic [$clog2(BURSTS):0] length_count;
  logic [AXI_LEN_W:0] beats;
  logic aw_done;
  logic w_done;
  logic burst_done;

  assign aw_done = aw_valid && aw_ready;
  assign w_done = w_valid && w_ready;
  assign burst_done = w_done && w_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      length_wr <= '0;
      length_rd <= '0;
      length_count <= '0;
      beats <= '0;
    end else begin
      if (aw_done) begin
        lengths[length_wr] <= aw_len;
        length_wr <= length_wr + 1'b1;
      end
      if (burst_done) begin
        length_rd <= length_rd + 1'b1;
      end
      if (w_done) begin
        beats <= w_last ? '0 : beats + 1'b1;
      end
      length_count <= length_count + ($clog2(
          BURSTS
      ) + 1)'(aw_done) - ($clog2(
          BURSTS
      ) + 1)'(burst_done);
    end
  end

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_done |-> length_count != '0 || aw_done)
  else $error("write arbiter sent data before its address");

  a_burst_length :
  assert property (@(posedge clk) disable iff (!rst_n) burst_done && length_count != '0 |->
                   beats == (AXI_LEN_W + 1)'(lengths[length_rd]))
  else $error("write arbiter burst length differs from awlen");

  a_burst_last :
  assert property (@(posedge clk) disable iff (!rst_n) w_done && !w_last && length_count != '0 |->
                   beats < (AXI_LEN_W + 1)'(lengths[length_rd]))
  else $error("write arbiter burst missing wlast");

  // writer side of the grant
  // A writer may go 64 cycles with wready offered and no beat, because the result
  // writer first steps through up to three dropped bursts of at most 15 beats each.
  localparam int unsigned FOLLOW_LIMIT = 64;
  localparam int unsigned FOLLOW_W = $clog2(FOLLOW_LIMIT + 1);
  localparam int unsigned GRANTED_W = $clog2(BURSTS + 1);

  for (genvar index = 0; index < N; index++) begin : g_follow
    logic writer_aw_done;
    logic writer_w_done;
    logic writer_burst_done;
    logic [GRANTED_W-1:0] granted;
    logic [FOLLOW_W-1:0] waiting;

    assign writer_aw_done = writer_aw_valid[index] && aw_grant[index];
    assign writer_w_done = writer_w_valid[index] && writer_w_ready[index];
    assign writer_burst_done = writer_w_done && writer_w_last[index];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        granted <= '0;
        waiting <= '0;
      end else begin
        granted <= granted + GRANTED_W'(writer_aw_done) - GRANTED_W'(writer_burst_done);
        if (writer_w_done || granted == '0) begin
          waiting <= '0;
        end else if (writer_w_ready[index] && waiting != '1) begin
          waiting <= waiting + 1'b1;
        end
      end
    end

    a_w_offered :
    assert property (@(posedge clk) disable iff (!rst_n)
        writer_w_valid[index] |-> granted != '0 || writer_aw_valid[index])
    else $error("writer sent data with no address offered or granted");

    a_w_granted_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        writer_w_valid[index] && !writer_w_ready[index] && granted != '0 |=> writer_w_valid[index])
    else $error("writer withdrew the data of a granted burst");

    a_w_follows :
    assert property (@(posedge clk) disable iff (!rst_n) waiting < FOLLOW_W'(FOLLOW_LIMIT))
    else $error("granted burst got no data from its writer");

    a_burst_granted :
    assert property (@(posedge clk) disable iff (!rst_n) !writer_burst_done || granted != '0)
    else $error("writer ended a burst that was not granted");
  end

  // Only the append writer may withdraw an address that is not granted, and no writer changes
  // one while it is offered.
  for (genvar index = 0; index < N; index++) begin : g_offer
    logic [AXI_ID_W + ADDR_W + AXI_LEN_W-1:0] offer;
    logic [AXI_ID_W + ADDR_W + AXI_LEN_W-1:0] offer_q;

    // The previous offer is kept by hand. Verilator does not build $stable of an unpacked
    // array element, and takes $past of a signal in a generate loop from the first iteration.
    assign offer = {writer_id[index], writer_addr[index], writer_len[index]};

    always_ff @(posedge clk) begin
      offer_q <= offer;
    end

    if (index == WRITER_APPEND) begin : g_may_withdraw
      a_aw_offer_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
          writer_aw_valid[index] && !aw_grant[index] |=> !writer_aw_valid[index] || offer == offer_q)
      else $error("writer changed an address before its grant");
    end else begin : g_holds
      a_aw_offer_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          writer_aw_valid[index] && !aw_grant[index] |=> writer_aw_valid[index] && offer == offer_q)
      else $error("writer withdrew or changed an address before its grant");
    end

    a_grant_offered :
    assert property (@(posedge clk) disable iff (!rst_n) aw_grant[index] |-> writer_aw_valid[index])
    else $error("write arbiter granted a writer with no address");
  end

  // The address is taken from the writer in the cycle of its grant, into a free output.
  logic [$clog2(N > 1 ? N : 2)-1:0] grant_index;
  logic [AXI_ID_W-1:0] taken_id;
  logic [ADDR_W-1:0] taken_addr;
  logic [AXI_LEN_W-1:0] taken_len;

  always_comb begin
    grant_index = '0;
    for (int index = 0; index < N; index++) begin
      if (aw_grant[index]) begin
        grant_index = $bits(grant_index)'(index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_grant != '0) begin
      taken_id   <= writer_id[grant_index];
      taken_addr <= writer_addr[grant_index];
      taken_len  <= writer_len[grant_index];
    end
  end

  a_grant_output_free :
  assert property (@(posedge clk) disable iff (!rst_n) aw_grant != '0 |-> !aw_valid || aw_ready)
  else $error("write arbiter granted while its address output was held");

  a_aw_from_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid |-> aw_id == taken_id && aw_addr == taken_addr && aw_len == taken_len)
  else $error("write arbiter address differs from the one granted");

  // W beats come from the writers in grant order, which is the AW order.
  localparam int unsigned ORDER_COUNT_W = $clog2(BURSTS) + 1;

  logic [$bits(grant_index)-1:0] order[BURSTS];
  logic [$clog2(BURSTS)-1:0] order_wr;
  logic [$clog2(BURSTS)-1:0] order_rd;
  logic [ORDER_COUNT_W-1:0] order_count;
  logic [$bits(grant_index)-1:0] owner;

  assign owner = order[order_rd];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_wr <= '0;
      order_rd <= '0;
      order_count <= '0;
    end else begin
      if (aw_grant != '0) begin
        order[order_wr] <= grant_index;
        order_wr <= order_wr + 1'b1;
      end
      if (burst_done) begin
        order_rd <= order_rd + 1'b1;
      end
      order_count <= order_count + ORDER_COUNT_W'(aw_grant != '0) - ORDER_COUNT_W'(burst_done);
    end
  end

  a_w_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_valid |-> order_count != '0 && writer_w_valid[owner] && w_data == writer_w_data[owner]
      && w_strb == writer_w_strb[owner] && w_last == writer_w_last[owner])
  else $error("write arbiter data beat not from the writer of the oldest granted burst");

  a_w_ready_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      (writer_w_ready & ~(N'(1) << owner)) == '0 && (writer_w_ready == '0 || order_count != '0))
  else $error("write arbiter offered wready to a writer out of grant order");

  a_w_accept :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && w_ready |-> writer_w_ready[owner])
  else $error("write arbiter took a data beat that its writer did not see accepted");

endmodule

bind bza_wr_arb bza_wr_arb_chk #(
    .N(N)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .aw_valid(axi.awvalid),
    .aw_ready(axi.awready),
    .aw_id(axi.awid),
    .aw_addr(axi.awaddr),
    .aw_len(axi.awlen),
    .w_valid(axi.wvalid),
    .w_ready(axi.wready),
    .w_data(axi.wdata),
    .w_strb(axi.wstrb),
    .w_last(axi.wlast),
    .b_valid(axi.bvalid),
    .b_ready(axi.bready),
    .b_match(b_match),
    .aw_grant(aw_grant),
    .id_known(id_known),
    .writer_id(aw_id),
    .known_id(id_of),
    .writer_aw_valid(aw_valid),
    .writer_addr(aw_addr),
    .writer_len(aw_len),
    .writer_w_valid(w_valid),
    .writer_w_data(w_data),
    .writer_w_strb(w_strb),
    .writer_w_ready(w_ready),
    .writer_w_last(w_last)
);
