// testbench processes share counters and start from declared values
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
module tb_wrarb;
  import bza_pkg::*;

  localparam int unsigned N = 3;
  localparam int unsigned BURSTS = 80;
  localparam int unsigned SEED_WRARB = 32'h5752_4152;
  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned RESET_AT = 3000;
  localparam logic [AXI_ID_W-1:0] WRITER_ID[N] = '{4'd5, 4'd2, 4'd9};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned epoch = 0;
  bit releasing = 1'b0;
  logic first_cycle;
  bit first_seen = 1'b0;

  always #5 clk = !clk;

  bza_axi_wr_if writer_if[N] ();
  bza_axi_wr_if mem_if ();

  bza_wr_arb #(
      .N(N)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .writer(writer_if),
      .axi(mem_if)
  );

  // progress watchdog
  localparam int unsigned STALL_LIMIT = 10000;

  logic progress;
  int unsigned stall_cycles = 0;

  assign progress = (mem_if.awvalid && mem_if.awready) || (mem_if.wvalid && mem_if.wready)
      || (mem_if.bvalid && mem_if.bready);

  always @(posedge clk) begin
    if (!rst_n || progress) stall_cycles <= 0;
    else stall_cycles <= stall_cycles + 1;
    if (stall_cycles >= STALL_LIMIT) $fatal(1, "tb_wrarb: no progress for %0d cycles", STALL_LIMIT);
  end

  // true with odds of n to 1, or 1 to n
  function automatic bit often(input int unsigned n);
    return $urandom_range(n) != 0;
  endfunction

  function automatic bit seldom(input int unsigned n);
    return $urandom_range(n) == 0;
  endfunction

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_wrarb: %s", what);
    end
  endfunction

  function automatic logic [AXI_DATA_W-1:0] pattern(input int writer, input int seq,
                                                    input int beat);
    logic [AXI_DATA_W-1:0] value;
    for (int word = 0; word < AXI_DATA_W / 32; word++) begin
      value[word*32+:32] = 32'(writer * 32'h0101_0101) ^ 32'(seq * 32'h0001_0003) ^
          32'(beat * 32'h0100_0007) ^ 32'(word * 32'h9E37_79B9);
    end
    return value;
  endfunction

  // per writer burst plans, drawn once per epoch
  int unsigned plan_len[N][BURSTS];
  int unsigned aw_next[N];
  int unsigned w_burst[N];
  int unsigned w_beat[N];
  int unsigned b_count[N];
  logic [1:0] expect_resp[N][$];

  // memory side
  typedef struct {
    int writer;
    int seq;
    int len;
  } burst_rec_t;
  typedef struct {
    int writer;
    logic [1:0] resp;
    int unsigned due;
  } response_t;
  burst_rec_t aw_log[$];
  int unsigned mem_beat;
  response_t responses[$];
  logic resp_active;
  int resp_index;

  function automatic int writer_of_id(input logic [AXI_ID_W-1:0] id);
    for (int writer = 0; writer < N; writer++) begin
      if (WRITER_ID[writer] == id) begin
        return writer;
      end
    end
    return -1;
  endfunction

  task automatic new_epoch();
    for (int writer = 0; writer < N; writer++) begin
      for (int burst = 0; burst < BURSTS; burst++) begin
        plan_len[writer][burst] = 1 + $urandom_range(15);
      end
      aw_next[writer] = 0;
      w_burst[writer] = 0;
      w_beat[writer]  = 0;
      b_count[writer] = 0;
      expect_resp[writer].delete();
    end
    aw_log.delete();
    responses.delete();
    mem_beat = 0;
    resp_active = 1'b0;
  endtask

  // writers
  for (genvar writer = 0; writer < N; writer++) begin : g_writer
    bit aw_free;
    bit w_free;
    bit w_open;

    always @(posedge clk) begin
      if (!rst_n) begin
        // the first address is offered in the cycle in which reset is released
        writer_if[writer].awvalid <= releasing;
        writer_if[writer].awid <= WRITER_ID[writer];
        writer_if[writer].awaddr <= {32'(epoch), 4'(writer), 16'd0, 12'h000};
        writer_if[writer].awlen <= AXI_LEN_W'(plan_len[writer][0] - 1);
        writer_if[writer].awsize <= 3'd6;
        writer_if[writer].awburst <= 2'b01;
        writer_if[writer].wvalid <= 1'b0;
        writer_if[writer].bready <= 1'b0;
      end else begin
        // address, held until accepted
        if (writer_if[writer].awvalid && writer_if[writer].awready) begin
          aw_next[writer]++;
          writer_if[writer].awvalid <= 1'b0;
        end
        aw_free = !writer_if[writer].awvalid || writer_if[writer].awready;
        if (aw_free && aw_next[writer] < BURSTS && often(3)) begin
          automatic logic [15:0] seq = 16'(aw_next[writer]);
          writer_if[writer].awvalid <= 1'b1;
          writer_if[writer].awid <= WRITER_ID[writer];
          writer_if[writer].awaddr <= {32'(epoch), 4'(writer), seq, 12'h000};
          writer_if[writer].awlen <= AXI_LEN_W'(plan_len[writer][aw_next[writer]] - 1);
          writer_if[writer].awsize <= 3'd6;
          writer_if[writer].awburst <= 2'b01;
        end

        // data, only for bursts whose address has been presented
        if (writer_if[writer].wvalid && writer_if[writer].wready) begin
          if (writer_if[writer].wlast) begin
            w_burst[writer]++;
            w_beat[writer] = 0;
          end else begin
            w_beat[writer]++;
          end
          writer_if[writer].wvalid <= 1'b0;
        end
        w_free = !writer_if[writer].wvalid || writer_if[writer].wready;
        w_open = w_burst[writer] < aw_next[writer] + 32'(writer_if[writer].awvalid);
        if (w_free && w_open && w_burst[writer] < BURSTS && often(3)) begin
          writer_if[writer].wvalid <= 1'b1;
          writer_if[writer].wdata  <= pattern(writer, w_burst[writer], w_beat[writer]);
          writer_if[writer].wstrb  <= '1;
          writer_if[writer].wlast  <= w_beat[writer] == plan_len[writer][w_burst[writer]] - 1;
        end

        // responses
        if (writer_if[writer].bvalid && writer_if[writer].bready) begin
          check(writer_if[writer].bid == WRITER_ID[writer], "response with another writer's ID");
          if (expect_resp[writer].size() == 0) begin
            check(1'b0, "response without a burst");
          end else begin
            check(writer_if[writer].bresp == expect_resp[writer].pop_front(),
                  "response code out of order");
          end
          b_count[writer]++;
        end
        writer_if[writer].bready <= often(4);
      end
    end
  end

  // memory model
  always @(posedge clk) begin
    if (!rst_n) begin
      mem_if.awready <= 1'b0;
      mem_if.wready  <= 1'b0;
      mem_if.bvalid  <= 1'b0;
    end else begin
      if (mem_if.awvalid && mem_if.awready) begin
        automatic int writer = writer_of_id(mem_if.awid);
        check(writer >= 0, "address with an unknown ID");
        aw_log.push_back('{writer: writer, seq: int'(mem_if.awaddr[27:12]),
                         len: int'(mem_if.awlen) + 1});
        check(int'(mem_if.awaddr[31:28]) == writer, "address routed from the wrong writer");
      end
      if (mem_if.wvalid && mem_if.wready) begin
        if (aw_log.size() == 0) begin
          check(1'b0, "data before any address");
        end else begin
          automatic burst_rec_t burst = aw_log[0];
          check(mem_if.wdata == pattern(burst.writer, burst.seq, mem_beat),
                "data beat out of address order");
          check(mem_if.wlast == (mem_beat == burst.len - 1), "wlast misplaced");
          if (mem_if.wlast) begin
            automatic logic [1:0] resp = seldom(9) ? 2'b10 : 2'b00;
            responses.push_back('{writer: burst.writer, resp: resp,
                                due: cycle + 1 + $urandom_range(40)});
            expect_resp[burst.writer].push_back(resp);
            void'(aw_log.pop_front());
            mem_beat = 0;
          end else begin
            mem_beat++;
          end
        end
      end
      mem_if.awready <= often(3);
      mem_if.wready  <= often(3);

      // responses reorder across IDs and stay in order within one
      if (mem_if.bvalid && mem_if.bready) begin
        responses.delete(resp_index);
        resp_active = 1'b0;
        mem_if.bvalid <= 1'b0;
      end
      if (!resp_active) begin
        automatic int candidates[$];
        for (int index = 0; index < responses.size(); index++) begin
          automatic bit oldest = 1'b1;
          for (int older = 0; older < index; older++) begin
            if (responses[older].writer == responses[index].writer) begin
              oldest = 1'b0;
            end
          end
          if (oldest && responses[index].due <= cycle) begin
            candidates.push_back(index);
          end
        end
        if (candidates.size() != 0) begin
          resp_index  = candidates[$urandom_range(candidates.size()-1)];
          resp_active = 1'b1;
          mem_if.bvalid <= 1'b1;
          mem_if.bid <= WRITER_ID[responses[resp_index].writer];
          mem_if.bresp <= responses[resp_index].resp;
        end
      end
    end
  end

  // a grant in the first cycle after reset
  always @(posedge clk) begin
    first_cycle <= releasing;
    if (rst_n && first_cycle) begin
      check(dut.aw_grant != '0, "address offered in the first cycle after reset granted");
      first_seen = 1'b1;
    end
  end

  // nothing offered in reset, on either side
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      check(!mem_if.awvalid && !mem_if.wvalid && !mem_if.bready, "manager handshake in reset");
    end
  end

  for (genvar writer = 0; writer < N; writer++) begin : g_quiet
    always @(posedge clk) begin
      if (!rst_n) begin
        check(!writer_if[writer].awready && !writer_if[writer].wready && !writer_if[writer].bvalid,
              "writer handshake in reset");
      end
    end
  end

  function automatic bit all_done();
    for (int writer = 0; writer < N; writer++) begin
      if (b_count[writer] != BURSTS) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  initial begin
    void'($urandom(SEED_WRARB));
    new_epoch();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // traffic cut by a reset
    while (cycle < RESET_AT) begin
      @(posedge clk);
    end
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    epoch++;
    new_epoch();
    releasing <= 1'b1;
    @(posedge clk);
    releasing <= 1'b0;
    rst_n <= 1'b1;

    // a fresh run to completion, starting in the first cycle after reset
    while (!all_done() && cycle < WATCHDOG) begin
      @(posedge clk);
    end
    check(all_done(), "every burst answered after the reset");
    check(first_seen, "first cycle after reset observed");
    repeat (10) @(posedge clk);
    check(aw_log.size() == 0 && responses.size() == 0, "memory model drained");
    $display("tb_wrarb: finished after %0d cycles", cycle);
    $display("tb_wrarb: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_wrarb: failures");
    end
    $finish;
  end

  initial begin
    #(64'(WATCHDOG) * 10 + 1000);
    $fatal(1, "tb_wrarb: watchdog expired");
  end

endmodule
