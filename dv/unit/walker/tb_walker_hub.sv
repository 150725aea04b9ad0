// testbench processes keep their bookkeeping in blocking assignments
/* verilator lint_off BLKSEQ */
module tb_walker_hub
  import bza_pkg::*;
  import tb_walker_mem_pkg::*;
(
    input logic clk,
    input logic rst_n,
    bza_rd_if.hub rd,
    input int latency_min,
    input int latency_max,
    input int max_outstanding,
    input int accept_pct,
    input int stall_pct
);

  typedef struct {
    logic [ADDR_W-1:0] addr;
    int beats;
    logic narrow;
    logic [JOB_W-1:0] job;
    longint due;
  } request_t;

  request_t queue[$];
  int beat;
  longint cycle;
  int open_by_job[NUM_JOBS];

  function automatic int outstanding(input logic [JOB_W-1:0] job);
    return open_by_job[job];
  endfunction

  function automatic logic [AXI_DATA_W-1:0] beat_data(input request_t request, input int index);
    logic [AXI_DATA_W-1:0] data;
    logic [ADDR_W-1:0] addr;
    if (request.narrow) begin
      for (int w = 0; w < AXI_DATA_W / 32; w++) begin
        data[32*w+:32] = $urandom;
      end
      data[64*request.addr[5:3]+:32] = read_word(request.addr);
      data[64*request.addr[5:3]+32+:32] = read_word(request.addr + 4);
    end else begin
      addr = request.addr + ADDR_W'(64 * index);
      for (int w = 0; w < AXI_DATA_W / 32; w++) begin
        data[32*w+:32] = read_word(addr + ADDR_W'(4 * w));
      end
    end
    return data;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      queue.delete();
      beat  = 0;
      cycle = 0;
      for (int j = 0; j < NUM_JOBS; j++) begin
        open_by_job[j] = 0;
      end
      rd.req_ready <= 1'b0;
      rd.rsp_valid <= 1'b0;
    end else begin
      request_t request;
      cycle++;
      if (rd.req_valid && rd.req_ready) begin
        request.addr = rd.req_addr;
        request.beats = rd.req_narrow ? 1 : int'(rd.req_beats_m1) + 1;
        request.narrow = rd.req_narrow;
        request.job = rd.req_job;
        request.due = cycle + longint'(latency_min) +
            longint'($urandom_range(latency_max - latency_min));
        queue.push_back(request);
        open_by_job[rd.req_job]++;
      end
      if (rd.rsp_valid && rd.rsp_ready) begin
        beat++;
        if (beat == queue[0].beats) begin
          open_by_job[queue[0].job]--;
          void'(queue.pop_front());
          beat = 0;
        end
      end
      rd.req_ready <= (queue.size() < max_outstanding) && ($urandom_range(99) < accept_pct);
      if (rd.rsp_valid && !rd.rsp_ready) begin
        rd.rsp_valid <= 1'b1;
      end else if (queue.size() != 0 && queue[0].due <= cycle && $urandom_range(
              99
          ) >= stall_pct) begin
        rd.rsp_valid <= 1'b1;
        rd.rsp_data  <= beat_data(queue[0], beat);
        rd.rsp_last  <= beat == queue[0].beats - 1;
        rd.rsp_err   <= error_at.exists(queue[0].addr);
      end else begin
        rd.rsp_valid <= 1'b0;
      end
    end
  end

endmodule
