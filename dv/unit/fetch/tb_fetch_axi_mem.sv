// model state is kept in blocking variables of clocked processes
/* verilator lint_off BLKSEQ */
module tb_fetch_axi_mem
  import bza_pkg::*;
  import tb_fetch_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk,
    input logic rst_n,
    bza_axi_rd_if.subordinate axi
);

  typedef struct {
    int unsigned id;
    logic [ADDR_W-1:0] addr;
    int unsigned len;
    int unsigned size;
    int unsigned beat;
    longint unsigned ready_at;
    bit kv;
    int unsigned uid;
  } burst_t;

  burst_t bursts[$];
  int unsigned outstanding;
  int unsigned meta_outstanding;
  random_source rng;
  longint unsigned cycle;
  int unsigned epoch;
  logic arready_q;
  logic rvalid_q;
  logic [AXI_ID_W-1:0] rid_q;
  logic [AXI_DATA_W-1:0] rdata_q;
  logic [1:0] rresp_q;
  logic rlast_q;
  int current;
  int ready[$];

  assign axi.arready = arready_q;
  assign axi.rvalid = rvalid_q;
  assign axi.rid = rid_q;
  assign axi.rdata = rdata_q;
  assign axi.rresp = rresp_q;
  assign axi.rlast = rlast_q;

  function automatic void take_ar();
    burst_t b;
    b.id = int'(axi.arid);
    b.addr = axi.araddr;
    b.len = int'(axi.arlen);
    b.size = int'(axi.arsize);
    b.beat = 0;
    b.ready_at = cycle + longint'(rng.range(mem_lat_min, mem_lat_max)) + longint'(mem_port_delay[PORT]);
    b.kv = axi.arid < AXI_ID_W'(META_ID_BASE);
    b.uid = 0;
    check(find(b.id) < 0, $sformatf("port %0d: ID %0d reused while outstanding", PORT, b.id));
    outstanding++;
    if (!b.kv) begin
      meta_outstanding++;
    end
    check(outstanding <= PORT_OUTSTANDING, $sformatf(
          "port %0d: %0d bursts outstanding", PORT, outstanding));
    check(meta_outstanding <= META_MAX_OUTSTANDING, $sformatf(
          "port %0d: %0d metadata bursts outstanding", PORT, meta_outstanding));
    if (outstanding > port_peak[PORT]) port_peak[PORT] = outstanding;
    if (meta_outstanding > meta_peak[PORT]) meta_peak[PORT] = meta_outstanding;
    check(axi.arburst == 2'b01, $sformatf("port %0d: burst type %0d", PORT, axi.arburst));
    if (b.kv) begin
      check(b.size == 6, $sformatf("port %0d: KV burst size %0d", PORT, b.size));
      if (kv_bursts.exists(b.addr)) begin
        kv_burst_t e;
        e = kv_bursts[b.addr];
        b.uid = e.uid;
        check(!e.issued, $sformatf("KV burst at %h issued twice", b.addr));
        check(e.len == b.len + 1, $sformatf(
              "KV burst at %h has %0d beats, expected %0d", b.addr, b.len + 1, e.len));
        check(
            e.port == PORT % 2, $sformatf(
            "KV burst at %h on port %0d, a %s port expected", b.addr, PORT, e.port != 0 ? "V" : "K"
            ));
        e.issued = 1'b1;
        kv_bursts[b.addr] = e;
        kv_issued[e.uid] = kv_issued[e.uid] + 1;
        kv_open[e.uid] = kv_open[e.uid] + 1;
        // once the poison is registered only the address held in the port register may follow
        if (poison_time.exists(e.uid) && $time > poison_time[e.uid] + 2 * CLOCK_PERIOD) begin
          kv_late_ar[e.uid*NUM_PORTS+PORT] = kv_late_ar[e.uid*NUM_PORTS+PORT] + 1;
          check(kv_late_ar[e.uid*NUM_PORTS+PORT] <= 1, $sformatf(
                "partition %0d still issuing on port %0d after its poison", e.uid, PORT));
        end
      end else begin
        check(1'b0, $sformatf("port %0d: unexpected KV burst at %h", PORT, b.addr));
      end
    end else begin
      check(b.size == 6 || (b.size == 3 && b.len == 0), $sformatf(
            "port %0d: metadata burst size %0d length %0d", PORT, b.size, b.len));
      if (b.id < COMB_ID_BASE) begin
        meta_spread[3'((b.addr-META_BASE)>>28)][PORT]++;
      end
    end
    bursts.push_back(b);
  endfunction

  // oldest burst with this ID, or -1
  function automatic int find(input int unsigned id);
    for (int i = 0; i < bursts.size(); i++) begin
      if (bursts[i].id == id) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic void show_beat(input int index);
    burst_t b;
    logic [ADDR_W-1:0] line;
    b = bursts[index];
    line = (b.size == 6) ? b.addr + ADDR_W'(64 * b.beat) : b.addr;
    rvalid_q <= 1'b1;
    rid_q <= AXI_ID_W'(b.id);
    rdata_q <= mem_line(line);
    rlast_q <= b.beat == b.len;
    // SLVERR hits one beat, DECERR every beat from the chosen one to the end
    if (err_beat.exists(
            b.addr
        ) && (err_beat[b.addr] == int'(b.beat) ||
              (err_resp[b.addr] == RESP_DECERR && err_beat[b.addr] < int'(b.beat)))) begin
      rresp_q <= err_resp[b.addr];
    end else if (rng.pct(mem_exokay_pct)) begin
      rresp_q <= RESP_EXOKAY;
    end else begin
      rresp_q <= RESP_OKAY;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      bursts.delete();
      outstanding = 0;
      meta_outstanding = 0;
      cycle = 0;
      current = -1;
      epoch = mem_epoch;
      rng = new(mem_seed, PORT);
      arready_q <= 1'b0;
      rvalid_q  <= 1'b0;
      rlast_q   <= 1'b0;
      check(!axi.arvalid && !axi.rready, $sformatf("port %0d: arvalid or rready in reset", PORT));
    end else begin
      cycle++;
      if (epoch != mem_epoch) begin
        epoch = mem_epoch;
        rng   = new(mem_seed, PORT);
      end

      // beat accepted in the cycle that just ended
      if (rvalid_q && axi.rready) begin
        burst_t b;
        b = bursts[current];
        if (b.kv) begin
          kv_beats_sent++;
          if (rresp_q[1] && !poison_time.exists(b.uid)) begin
            poison_time[b.uid] = $time;
          end
        end
        if (rlast_q) begin
          bursts.delete(current);
          outstanding--;
          if (!b.kv) begin
            meta_outstanding--;
          end else if (kv_open.exists(b.uid)) begin
            kv_open[b.uid] = kv_open[b.uid] - 1;
          end
          current = -1;
        end else begin
          b.beat++;
          bursts[current] = b;
        end
      end

      if (axi.arvalid && arready_q) begin
        take_ar();
      end
      arready_q <= rng.pct(mem_arready_pct);

      // next beat from any ready burst, interleaved beat by beat or one whole burst at a time in
      // the order in which their latencies expire
      if (!rvalid_q || axi.rready) begin
        ready.delete();
        for (int i = 0; i < bursts.size(); i++) begin
          if (bursts[i].ready_at <= cycle && find(bursts[i].id) == i) begin
            ready.push_back(i);
          end
        end
        if (rng.pct(mem_stall_pct) || ready.size() == 0) begin
          rvalid_q <= 1'b0;
          if (mem_interleave) begin
            current = -1;
          end
        end else if (mem_interleave) begin
          current = ready[rng.range(0, ready.size()-1)];
          show_beat(current);
        end else begin
          if (current < 0) begin
            current = ready[0];
            foreach (ready[i]) begin
              if (bursts[ready[i]].ready_at < bursts[current].ready_at) begin
                current = ready[i];
              end
            end
          end
          show_beat(current);
        end
      end
    end
  end

endmodule
/* verilator lint_on BLKSEQ */
