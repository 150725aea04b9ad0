// testbench processes keep their bookkeeping in blocking assignments
/* verilator lint_off BLKSEQ */
module tb_qload_hub
  import bza_pkg::*;
  import tb_qload_mem_pkg::*;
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
    logic [JOB_W-1:0] job;
    bit error;
    longint due;
  } request_t;

  request_t queue[$];
  int beat;
  longint cycle;
  int open_by_job[NUM_JOBS];

  function automatic int outstanding(input logic [JOB_W-1:0] job);
    return open_by_job[job];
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
        request.addr  = rd.req_addr;
        request.beats = int'(rd.req_beats_m1) + 1;
        request.job   = rd.req_job;
        request.error = 1'b0;
        if (int'(request.addr[11:0]) + 64 * request.beats > 4096) begin
          $fatal(1, "tb_qload: burst at %h of %0d beats crosses a 4 KB boundary", request.addr,
                 request.beats);
        end
        for (int b = 0; b < request.beats; b++) begin
          if (error_at.exists(request.addr + ADDR_W'(64 * b))) begin
            request.error = 1'b1;
          end
        end
        if (request.error) begin
          error_burst[request.addr] = 1'b1;
        end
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
        rd.rsp_data  <= read_beat(queue[0].addr + ADDR_W'(64 * beat));
        rd.rsp_last  <= beat == queue[0].beats - 1;
        rd.rsp_err   <= queue[0].error;
      end else begin
        rd.rsp_valid <= 1'b0;
      end
    end
  end

endmodule
