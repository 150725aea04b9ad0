// model state is kept in blocking variables of clocked processes
/* verilator lint_off BLKSEQ */
module tb_fetch_comb_req
  import bza_pkg::*;
  import tb_fetch_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk,
    input logic rst_n,
    bza_comb_rd_if.combiner rd
);

  // bursts of each combiner ID, in the order in which their addresses were taken
  logic [ADDR_W-1:0] burst_addr[COMB_PORT_BURSTS];
  int unsigned burst_len[COMB_PORT_BURSTS];
  int unsigned burst_beat[COMB_PORT_BURSTS];
  bit burst_open[COMB_PORT_BURSTS];
  random_source rng;
  int unsigned epoch;
  logic ar_valid_q;
  logic [AXI_ID_W-1:0] ar_id_q;
  logic [ADDR_W-1:0] ar_addr_q;
  logic [AXI_LEN_W-1:0] ar_len_q;

  assign rd.ar_valid = ar_valid_q;
  assign rd.ar_id = ar_id_q;
  assign rd.ar_addr = ar_addr_q;
  assign rd.ar_len = ar_len_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      epoch = mem_epoch;
      rng   = new(mem_seed, PORT + 16);
      for (int r = 0; r < COMB_PORT_BURSTS; r++) begin
        burst_open[r] = 1'b0;
      end
      comb_open[PORT] = 0;
    end else begin
      if (epoch != mem_epoch) begin
        epoch = mem_epoch;
        rng   = new(mem_seed, PORT + 16);
      end

      if (rd.beat_valid) begin
        automatic int r = int'(rd.beat_id) - COMB_ID_BASE;
        check(r >= 0 && r < COMB_PORT_BURSTS && burst_open[r], $sformatf(
              "port %0d: combiner beat with ID %0d not outstanding", PORT, rd.beat_id));
        if (r >= 0 && r < COMB_PORT_BURSTS && burst_open[r]) begin
          check(
              rd.beat_data == mem_line(burst_addr[r] + ADDR_W'(64 * burst_beat[r])), $sformatf(
              "port %0d: combiner beat %0d of %h has wrong data", PORT, burst_beat[r], burst_addr[r]
              ));
          check(rd.beat_last == (burst_beat[r] + 1 == burst_len[r]), $sformatf(
                "port %0d: combiner last flag at beat %0d of %0d", PORT, burst_beat[r], burst_len[r]
                ));
          burst_beat[r]++;
          if (burst_beat[r] == burst_len[r]) begin
            burst_open[r] = 1'b0;
            comb_open[PORT]--;
            comb_answered++;
          end
        end
      end

      if (ar_valid_q && rd.ar_ready) begin
        ar_valid_q <= 1'b0;
      end
      if ((!ar_valid_q || rd.ar_ready) && rng.pct(comb_pct)) begin
        automatic int free = -1;
        for (int r = COMB_PORT_BURSTS - 1; r >= 0; r--) begin
          if (!burst_open[r] && !(ar_valid_q && !rd.ar_ready && ar_id_q == AXI_ID_W'(COMB_ID_BASE + r))) begin
            free = r;
          end
        end
        if (free >= 0) begin
          automatic int unsigned len = rng.range(1, MAX_BURST_BEATS);
          automatic int unsigned line = rng.range(0, 64 - len);
          burst_addr[free] = COMB_BASE + (ADDR_W'(rng.range(0, 255)) << 12) + ADDR_W'(64 * line);
          burst_len[free]  = len;
          burst_beat[free] = 0;
          burst_open[free] = 1'b1;
          comb_open[PORT]++;
          comb_issued++;
          ar_valid_q <= 1'b1;
          ar_id_q <= AXI_ID_W'(COMB_ID_BASE + free);
          ar_addr_q <= burst_addr[free];
          ar_len_q <= AXI_LEN_W'(len - 1);
        end
      end
    end
  end

endmodule
