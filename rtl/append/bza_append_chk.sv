module bza_append_chk
  import bza_pkg::*;
  import bza_append_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic part_valid,
    input logic part_ready,
    input logic part_append,
    input logic [BYPASS_JOBS-1:0] slot_valid,
    input append_job_t info[BYPASS_JOBS],
    input logic [BYPASS_JOBS-1:0] failed,
    input logic [BYPASS_JOBS-1:0] failed_pulsed,
    input logic [BYPASS_JOBS-1:0] reserved,
    input logic [BYPASS_JOBS-1:0] reserved_any,
    input logic [BYPASS_JOBS-1:0] done_sent,
    input logic [BYPASS_JOBS-1:0] ended,
    input logic [BYPASS_JOBS-1:0] taken,
    input logic [BYPASS_JOBS-1:0] writes_idle,
    input logic [BYPASS_JOBS-1:0] reads_idle,
    input logic [BYPASS_JOBS-1:0] free_now,
    input logic k_take,
    input logic [JOB_W-1:0] k_job,
    input logic [APPEND_IDX_W-1:0] k_index,
    input logic v_take,
    input logic [JOB_W-1:0] v_job,
    input logic [APPEND_IDX_W-1:0] v_index,
    input logic [BYPASS_JOBS-1:0] v_owed,
    input logic [JOB_W-1:0] owed_job[BYPASS_JOBS],
    input logic [BYPASS_JOBS-1:0] quant_write,
    input logic [SLOT_W-1:0] quant_slot,
    input logic [APPEND_IDX_W-1:0] quant_token,
    input logic quant_kv,
    input logic write_read,
    input logic [SLOT_W-1:0] write_slot,
    input logic [APPEND_IDX_W-1:0] write_token,
    input logic write_kv,
    input logic [NUM_QUEUES-1:0] queue_in,
    input logic [NUM_QUEUES-1:0] queue_full,
    input logic rsv_valid,
    input logic [JOB_W-1:0] rsv_job,
    input logic release_valid,
    input logic [SLOT_W-1:0] release_slot,
    input logic release_age_ok,
    input logic [NUM_JOBS-1:0] job_kill,
    input logic err_valid,
    input logic err_ready,
    input logic [JOB_W-1:0] err_job,
    input status_e err_status,
    input logic append_done_valid,
    input logic append_failed_valid,
    input logic append_reserved_valid
);

  // the scheduler sends only append jobs
  a_part_append :
  assert property (@(posedge clk) disable iff (!rst_n) part_valid && part_ready |-> part_append)
  else $error("append path took a job without append set");

  // no job in two slots
  for (genvar a = 0; a < BYPASS_JOBS; a++) begin : g_slot_a
    for (genvar b = a + 1; b < BYPASS_JOBS; b++) begin : g_slot_b
      a_job_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(slot_valid[a] && slot_valid[b] && info[a].job == info[b].job))
      else $error("job %0d held in slots %0d and %0d", info[a].job, a, b);
    end
  end

  // a slot is freed only when its tokens are taken or the job has ended, and the job has
  // reported and has nothing in flight
  for (genvar slot = 0; slot < BYPASS_JOBS; slot++) begin : g_slot
    a_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_now[slot] |-> done_sent[slot] && (taken[slot] || ended[slot]) && reads_idle[slot] &&
        writes_idle[slot])
    else $error("slot %0d freed early", slot);

    a_reserved :
    assert property (@(posedge clk) disable iff (!rst_n) reserved[slot] |-> reserved_any[slot])
    else $error("slot %0d reserved without a range", slot);

    a_pulse_once :
    assert property (@(posedge clk) disable iff (!rst_n) failed_pulsed[slot] |-> failed[slot])
    else $error("slot %0d reported failed without a failure", slot);
  end

  // every V pull of an appended token finds its slot, and an owed V is never overwritten
  logic [BYPASS_JOBS-1:0] v_hit;

  for (genvar slot = 0; slot < BYPASS_JOBS; slot++) begin : g_hit
    assign v_hit[slot] = v_owed[slot] ? owed_job[slot] == v_job :
        slot_valid[slot] && info[slot].job == v_job;

    a_owed_kept :
    assert property (@(posedge clk) disable iff (!rst_n) quant_write[slot] |-> !v_owed[slot])
    else $error("slot %0d quantized while the last V of its previous job is owed", slot);
  end

  a_v_take :
  assert property (@(posedge clk) disable iff (!rst_n) v_take |-> $onehot(v_hit))
  else $error("V pull of job %0d matches %0d slots", v_job, $countones(v_hit));

  // the bypass RAMs return the old row on a read of the row being written
  logic quant_any;
  logic k_row_written;
  logic v_row_written;
  logic write_row_written;

  assign quant_any = quant_write != '0;
  assign k_row_written = quant_any && !quant_kv && slot_valid[quant_slot] &&
      info[quant_slot].job == k_job && quant_token == k_index;
  assign v_row_written = quant_any && quant_kv && v_hit[quant_slot] && quant_token == v_index;
  assign write_row_written = quant_any && quant_kv == write_kv && quant_slot == write_slot &&
      quant_token == write_token;

  a_k_row :
  assert property (@(posedge clk) disable iff (!rst_n) k_take |-> !k_row_written)
  else $error("K lookup of job %0d token %0d in the cycle of its write", k_job, k_index);

  a_v_row :
  assert property (@(posedge clk) disable iff (!rst_n) v_take |-> !v_row_written)
  else $error("V lookup of job %0d token %0d in the cycle of its write", v_job, v_index);

  a_write_row :
  assert property (@(posedge clk) disable iff (!rst_n) write_read |-> !write_row_written)
  else $error("write stage read of slot %0d token %0d as it is written", write_slot, write_token);

  a_write_read :
  assert property (@(posedge clk) disable iff (!rst_n) write_read |-> !(write_kv ? v_take : k_take))
  else $error("write stage read on a side that the token merge reads");

  // stage queues never overflow
  for (genvar stage = 0; stage < NUM_QUEUES; stage++) begin : g_queue
    a_queue :
    assert property (@(posedge clk) disable iff (!rst_n) queue_in[stage] |-> !queue_full[stage])
    else $error("append stage queue %0d overflow", stage);
  end

  // a killed job reserves nothing
  a_rsv_kill :
  assert property (@(posedge clk) disable iff (!rst_n) rsv_valid |-> !job_kill[rsv_job])
  else $error("reservation of killed job %0d", rsv_job);

  // a failed append gives up its ranges only after the younger jobs are marked
  a_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> failed_pulsed[release_slot] && writes_idle[release_slot] &&
      release_age_ok)
  else $error("release of slot %0d too early", release_slot);

  // error report held until taken
  a_err_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_valid && !err_ready |=> err_valid && $stable(
      err_job
  ) && $stable(
      err_status
  ))
  else $error("append error report changed before it was taken");

  a_err_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_valid |-> err_status inside {ST_TABLE_FAULT, ST_SCALE_FAULT, ST_READ_ERROR,
      ST_WRITE_ERROR, ST_SOURCE_INVALID})
  else $error("append reported status %0d", err_status);

  // one report of each kind per cycle, never with the reset asserted
  // The reports are registered pulses: one raised in the cycle before a reset is still high
  // at the first edge that samples rst_n low, where the scheduler and the job table reset
  // their input registers and the front gates the pulses with rst_n, so the check starts at
  // the second edge of the reset.
  a_reports_reset :
  assert property (@(posedge clk)
      !rst_n && $past(!rst_n) |-> !append_done_valid && !append_failed_valid &&
      !append_reserved_valid)
  else $error("append report during reset");

endmodule

bind bza_append bza_append_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .part_valid(part.valid),
    .part_ready(part.ready),
    .part_append(part.part.job.append),
    .slot_valid(slot_valid),
    .info(info),
    .failed(failed),
    .failed_pulsed(failed_pulsed),
    .reserved(reserved),
    .reserved_any(reserved_any),
    .done_sent(done_sent),
    .ended(ended),
    .taken(taken),
    .writes_idle(writes_idle),
    .reads_idle(reads_idle),
    .free_now(free_now),
    .k_take(bypass.k_take),
    .k_job(bypass.k_job),
    .k_index(bypass.k_index),
    .v_take(bypass.v_take),
    .v_job(bypass.v_job),
    .v_index(bypass.v_index),
    .v_owed(v_owed),
    .owed_job(owed_job),
    .quant_write(quant_valid ? BYPASS_JOBS'(1) << quant_slot : '0),
    .quant_slot(quant_slot),
    .quant_token(quant_token),
    .quant_kv(quant_kv),
    .write_read(bypass_rd_valid && bypass_rd_ready),
    .write_slot(bypass_rd_slot),
    .write_token(bypass_rd_token),
    .write_kv(bypass_rd_kv),
    .queue_in(queue_in),
    .queue_full(queue_full),
    .rsv_valid(rsv.valid),
    .rsv_job(rsv.job),
    .release_valid(release_valid),
    .release_slot(release_slot),
    .release_age_ok(fail_age[release_slot] > AGE_W'(DEP_MARK_LATENCY)),
    .job_kill(job_kill),
    .err_valid(err.valid),
    .err_ready(err.ready),
    .err_job(err.job),
    .err_status(err.status),
    .append_done_valid(append_done_valid),
    .append_failed_valid(append_failed_valid),
    .append_reserved_valid(append_reserved_valid)
);
