// model state is kept in blocking variables of clocked processes
/* verilator lint_off BLKSEQ */
module tb_fetch_meta_req
  import bza_pkg::*;
  import tb_fetch_pkg::*;
#(
    parameter int unsigned INDEX = 0
) (
    input logic clk,
    input logic rst_n,
    bza_rd_if.requester rd,
    input int unsigned target,
    input int unsigned valid_pct,
    input int unsigned ready_pct,
    input int unsigned narrow_pct,
    input int unsigned err_pct,
    input longint unsigned seed,
    input int unsigned epoch,
    input logic kill,
    input logic stop,
    input logic pause,
    output int unsigned issued,
    output int unsigned answered,
    output int unsigned dropped
);

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    bit last;
    bit err;
    bit may_drop;
  } expect_t;

  expect_t expected[$];
  random_source rng;
  int unsigned my_epoch;
  int unsigned serial;
  logic req_valid_q;
  logic [ADDR_W-1:0] req_addr_q;
  logic [4:0] req_beats_m1_q;
  logic req_narrow_q;
  logic rsp_ready_q;
  bit ready_draw;

  assign rd.req_valid = req_valid_q;
  assign rd.req_addr = req_addr_q;
  assign rd.req_beats_m1 = req_beats_m1_q;
  assign rd.req_narrow = req_narrow_q;
  assign rd.req_job = JOB_W'(INDEX);
  assign rd.req_check = INDEX != META_REQ_SOURCE;
  assign rd.rsp_ready = rsp_ready_q;

  // each request gets its own 8 KB window so that injected errors stay with it
  function automatic void draw_request();
    logic [ADDR_W-1:0] base;
    int unsigned beats;
    base = META_BASE + (ADDR_W'(INDEX) << 28) + (ADDR_W'(serial) << 13);
    serial++;
    if (rng.pct(narrow_pct)) begin
      req_narrow_q <= 1'b1;
      req_addr_q <= base + ADDR_W'(8 * rng.range(0, 1023));
      req_beats_m1_q <= '0;
    end else begin
      beats = rng.range(1, MAX_BURST_BEATS);
      req_narrow_q <= 1'b0;
      req_addr_q <= base + ADDR_W'(64 * rng.range(0, 127 - beats));
      req_beats_m1_q <= 5'(beats - 1);
    end
    req_valid_q <= 1'b1;
  endfunction

  // errors are injected only into requests inside one 4 KB page
  function automatic void accept_request();
    int unsigned beats;
    bit inject;
    logic [ADDR_W-1:0] last_byte;
    logic [ADDR_W-1:0] first_page;
    logic [ADDR_W-1:0] last_page;
    expect_t e;
    beats = req_narrow_q ? 1 : int'(req_beats_m1_q) + 1;
    last_byte = req_narrow_q ? req_addr_q + 7 : req_addr_q + ADDR_W'(64 * beats - 1);
    first_page = req_addr_q >> 12;
    last_page = last_byte >> 12;
    inject = first_page == last_page && rng.pct(err_pct);
    if (inject) begin
      err_beat[req_addr_q] = int'(rng.range(0, beats - 1));
      err_resp[req_addr_q] = rng.pct(50) ? RESP_SLVERR : RESP_DECERR;
    end
    for (int i = 0; i < int'(beats); i++) begin
      e.data = req_narrow_q ? mem_line(req_addr_q) : mem_line(req_addr_q + ADDR_W'(64 * i));
      e.last = i == int'(beats) - 1;
      // the descriptor reader sees the error on the failing beats only, the others on every beat
      e.err = inject && (INDEX != META_REQ_DESC || i == err_beat[req_addr_q] ||
          (err_resp[req_addr_q] == RESP_DECERR && i > err_beat[req_addr_q]));
      e.may_drop = 1'b0;
      expected.push_back(e);
    end
    issued++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
      req_valid_q <= 1'b0;
      rsp_ready_q <= 1'b0;
      issued = 0;
      answered = 0;
      dropped = 0;
      serial = 0;
      my_epoch = epoch;
      rng = new(seed, 100 + INDEX);
    end else begin
      if (my_epoch != epoch) begin
        my_epoch = epoch;
        rng = new(seed, 100 + INDEX);
        issued = 0;
        answered = 0;
        dropped = 0;
      end

      if (rd.rsp_valid && rd.rsp_ready) begin
        if (expected.size() == 0) begin
          check(1'b0, $sformatf("requester %0d: response with nothing outstanding", INDEX));
        end else begin
          expect_t e;
          e = expected.pop_front();
          check(rd.rsp_last == e.last, $sformatf(
                "requester %0d: rsp_last %0d, expected %0d", INDEX, rd.rsp_last, e.last));
          // a beat not yet read when the job was killed may come back as an error without data
          if (e.may_drop && rd.rsp_err) begin
            dropped += int'(!e.err);
          end else begin
            check(rd.rsp_data == e.data, $sformatf("requester %0d: response data", INDEX));
            check(rd.rsp_err == e.err, $sformatf(
                  "requester %0d: rsp_err %0d, expected %0d", INDEX, rd.rsp_err, e.err));
          end
          if (e.last) begin
            answered++;
          end
        end
      end

      if (req_valid_q && rd.req_ready) begin
        accept_request();
        req_valid_q <= 1'b0;
      end
      if (kill) begin
        foreach (expected[i]) begin
          expected[i].may_drop = 1'b1;
        end
      end
      if ((!req_valid_q || rd.req_ready) && issued < target && !pause && rng.pct(valid_pct)) begin
        draw_request();
      end
      // only the job queue and the query loader may leave an answer waiting
      ready_draw = rng.pct(ready_pct);
      rsp_ready_q <= (ready_draw || !bza_fetch_pkg::META_HOLDING_READERS[INDEX]) && !stop;
    end
  end

endmodule
/* verilator lint_on BLKSEQ */
