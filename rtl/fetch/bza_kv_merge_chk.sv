module bza_kv_merge_chk
  import bza_pkg::*;
  import bza_fetch_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic tok_valid,
    input logic [JOB_W-1:0] tok_job,
    input logic [POS_W-1:0] tok_pos,
    input logic tok_first,
    input logic tok_last,
    input logic tok_kill,
    input logic v_req,
    input logic pull_empty,
    input logic query_commit,
    input logic drain_free,
    input logic take_query,
    input logic take_drain,
    input logic [CREDIT_W-1:0] query_credit_q,
    input logic [CREDIT_W-1:0] drain_credit_q,
    input logic send,
    input logic kill_send,
    input logic blk_valid,
    input logic [TOKEN_IDX_W:0] blk_tokens,
    input logic pull,
    input logic pull_bypass,
    input logic [PAIR_W-1:0] pull_pair,
    input logic [KV_SLOT_W-1:0] pull_slot,
    input logic [OWED_W-1:0] owed_q[PORT_PAIRS][REORDER_SLOTS]
);

  logic seen_q;
  logic [JOB_W-1:0] prev_job_q;
  logic [POS_W-1:0] prev_pos_q;
  logic prev_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
    end else if (tok_valid) begin
      seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (tok_valid) begin
      prev_job_q  <= tok_job;
      prev_pos_q  <= tok_pos;
      prev_last_q <= tok_last;
    end
  end

  // tokens in order
  a_first_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      tok_valid && seen_q |-> tok_first == prev_last_q)
  else $error("partition boundary out of order");

  a_first_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) tok_valid && !seen_q |-> tok_first)
  else $error("first token after reset without first");

  a_same_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      tok_valid && !tok_first |-> tok_job == prev_job_q)
  else $error("job changed inside a partition");

  // a kill token carries no position
  a_pos_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      tok_valid && !tok_first && !tok_kill |-> tok_pos == prev_pos_q + 1'b1)
  else $error("token position out of order");

  a_kill_last :
  assert property (@(posedge clk) disable iff (!rst_n) tok_valid && tok_kill |-> tok_last)
  else $error("kill token without last");

  a_head_tokens :
  assert property (@(posedge clk) disable iff (!rst_n) send |-> blk_valid && blk_tokens != '0)
  else $error("block with no tokens");

  // credits never negative and never wrap
  a_query_credit :
  assert property (@(posedge clk) disable iff (!rst_n) take_query |-> query_credit_q != '0)
  else $error("query credit taken below zero");

  a_drain_credit :
  assert property (@(posedge clk) disable iff (!rst_n) take_drain |-> drain_credit_q != '0)
  else $error("drain credit taken below zero");

  a_query_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) query_commit |-> query_credit_q != '1)
  else $error("query credit overflow");

  a_drain_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) drain_free |-> drain_credit_q != '1)
  else $error("drain credit overflow");

  a_one_decision :
  assert property (@(posedge clk) disable iff (!rst_n) !(send && kill_send))
  else $error("token and kill token in one cycle");

  // V pulls match sent tokens
  a_pull_known :
  assert property (@(posedge clk) disable iff (!rst_n) v_req |-> !pull_empty)
  else $error("V pulled for a token that was not sent");

  a_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      pull && !pull_bypass |-> owed_q[pull_pair][pull_slot] != '0)
  else $error("V pull for a slot with nothing owed");

endmodule

bind bza_kv_merge bza_kv_merge_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tok_valid(kv.tok_valid),
    .tok_job(kv.tok.job),
    .tok_pos(kv.tok.pos),
    .tok_first(kv.tok.first),
    .tok_last(kv.tok.last),
    .tok_kill(kv.tok.kill),
    .v_req(kv.v_req),
    .pull_empty(pull_empty),
    .query_commit(query_commit),
    .drain_free(drain_free),
    .take_query(take_query),
    .take_drain(take_drain),
    .query_credit_q(query_credit_q),
    .drain_credit_q(drain_credit_q),
    .send(send),
    .kill_send(kill_send),
    .blk_valid(blk_valid),
    .blk_tokens(blk.tokens),
    .pull(pull),
    .pull_bypass(pull_head.bypass),
    .pull_pair(pull_head.pair),
    .pull_slot(pull_head.slot),
    .owed_q(owed_q)
);
