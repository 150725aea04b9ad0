module bza_kv_issue_chk
  import bza_pkg::*;
  import bza_fetch_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic blocks_valid,
    input logic blocks_ready,
    input block_t block,
    input logic err_valid,
    input logic err_ready,
    input logic [JOB_W-1:0] err_job,
    input logic [ADDR_W-1:0] err_addr,
    input logic accept,
    input logic issue,
    input logic [FSLOT_W-1:0] in_fslot,
    input logic retire_now,
    input logic [FSLOT_W-1:0] retire_fslot,
    input logic [BURST_COUNT_W-1:0] bursts_q[FETCH_SLOTS],
    input logic [BURST_COUNT_W-1:0] ended[FETCH_SLOTS]
);

  logic block_wait_q;
  block_t block_q;
  logic err_wait_q;
  logic [JOB_W-1:0] err_job_q;
  logic [ADDR_W-1:0] err_addr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_wait_q <= 1'b0;
      err_wait_q   <= 1'b0;
    end else begin
      block_wait_q <= blocks_valid && !blocks_ready;
      err_wait_q   <= err_valid && !err_ready;
    end
  end

  always_ff @(posedge clk) begin
    block_q <= block;
    err_job_q <= err_job;
    err_addr_q <= err_addr;
  end

  // block records from the walker
  a_block_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_wait_q |-> blocks_valid && block == block_q)
  else $error("block record changed before ready");

  a_block_shape :
  assert property (@(posedge clk) disable iff (!rst_n) blocks_valid && !block.fault |->
      block.tokens != '0 && 32'(block.offset) + 32'(block.tokens) <= PAGE_TOKENS
      && block.k_addr[BEAT_SHIFT-1:0] == '0 && block.v_addr[BEAT_SHIFT-1:0] == '0)
  else $error("block record leaves its page");

  // burst accounting per partition
  for (genvar f = 0; f < FETCH_SLOTS; f++) begin : g_fslot
    a_bursts_floor :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(ended[f]) <= 32'(bursts_q[f]) + ((issue && in_fslot == FSLOT_W'(f)) ? 2 : 0))
    else $error("more bursts ended than were issued");
  end

  a_retire_clean :
  assert property (@(posedge clk) disable iff (!rst_n) retire_now |-> bursts_q[retire_fslot] == '0)
  else $error("partition retired with bursts in flight");

  a_retire_intake :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_now && accept |-> in_fslot != retire_fslot)
  else $error("block of a retiring fetch slot");

  // error report handshake
  a_err_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_wait_q |-> err_valid && err_job == err_job_q && err_addr == err_addr_q)
  else $error("error report changed before ready");

endmodule

bind bza_kv_issue bza_kv_issue_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .blocks_valid(blocks.valid),
    .blocks_ready(blocks.ready),
    .block(blocks.block),
    .err_valid(err.valid),
    .err_ready(err.ready),
    .err_job(err.job),
    .err_addr(err.addr),
    .accept(accept),
    .issue(issue),
    .in_fslot(in.fslot),
    .retire_now(retire_now),
    .retire_fslot(retire_fslot),
    .bursts_q(bursts_q),
    .ended(ended)
);
