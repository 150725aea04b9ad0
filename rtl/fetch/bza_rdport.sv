module bza_rdport
  import bza_pkg::*;
  import bza_fetch_pkg::*;
(
    input logic clk,
    input logic rst_n,
    bza_axi_rd_if.manager axi,
    input logic kv_valid,
    output logic kv_ready,
    input ar_req_t kv_ar,
    input logic meta_valid,
    output logic meta_ready,
    input ar_req_t meta_ar,
    output logic kv_beat_valid,
    output logic meta_beat_valid,
    output logic comb_beat_valid,
    output r_beat_t beat
);

  logic ar_valid_q;
  ar_req_t ar_q;
  logic meta_won_q;
  logic [OUTSTANDING_W-1:0] outstanding_q;
  logic rready_q;
  logic r_valid_q;
  r_beat_t beat_q;
  logic load;
  logic pick_meta;
  logic burst_end;

  // address channel
  assign load = (!ar_valid_q || axi.arready) && (outstanding_q < OUTSTANDING_W'(PORT_OUTSTANDING))
      && (kv_valid || meta_valid);
  assign pick_meta = meta_valid && (!kv_valid || !meta_won_q);
  assign kv_ready = load && !pick_meta;
  assign meta_ready = load && pick_meta;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      meta_won_q <= 1'b0;
    end else begin
      if (load) begin
        ar_valid_q <= 1'b1;
        meta_won_q <= pick_meta;
      end else if (axi.arready) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      ar_q <= pick_meta ? meta_ar : kv_ar;
    end
  end

  // a burst counts from its selection to its registered last beat
  assign burst_end = r_valid_q && beat_q.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OUTSTANDING_W'(load) - OUTSTANDING_W'(burst_end);
    end
  end

  // valid and ready are gated so that nothing is asserted before the first reset edge
  assign axi.arvalid = ar_valid_q && rst_n;
  assign axi.arid = ar_q.id;
  assign axi.araddr = ar_q.addr;
  assign axi.arlen = ar_q.len;
  assign axi.arsize = ar_q.size;
  assign axi.arburst = BURST_INCR;
  assign axi.rready = rready_q && rst_n;

  // read data channel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rready_q  <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      rready_q  <= 1'b1;
      r_valid_q <= axi.rvalid && axi.rready;
    end
  end

  // SLVERR and DECERR set rresp[1], and EXOKAY counts as OKAY
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] resp;
  /* verilator lint_on UNUSEDSIGNAL */

  assign resp = axi.rresp;

  always_ff @(posedge clk) begin
    if (axi.rvalid) begin
      beat_q.id   <= axi.rid;
      beat_q.data <= axi.rdata;
      beat_q.err  <= resp[1];
      beat_q.last <= axi.rlast;
    end
  end

  assign beat = beat_q;
  assign kv_beat_valid = r_valid_q && (beat_q.id < AXI_ID_W'(META_ID_BASE));
  assign meta_beat_valid = r_valid_q && (beat_q.id >= AXI_ID_W'(META_ID_BASE))
      && (beat_q.id < AXI_ID_W'(COMB_ID_BASE));
  assign comb_beat_valid = r_valid_q && (beat_q.id >= AXI_ID_W'(COMB_ID_BASE));

endmodule
