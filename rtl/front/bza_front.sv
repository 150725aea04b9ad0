module bza_front
  import bza_pkg::*;
  import bza_front_pkg::*;
(
    input logic clk,
    input logic rst_n,

    bza_axil_if.subordinate axil,
    bza_rd_if.requester desc_rd,
    bza_axi_wr_if.manager cpl_wr,
    bza_job_if.source job_out,
    bza_jobend_if.sink job_end,
    bza_err_if.sink err[NUM_ERR_SRC],

    output logic [NUM_JOBS-1:0] job_kill,
    output logic [NUM_JOBS-1:0] job_dep,

    output logic               seq_clear_valid,
    output logic [  SEQ_W-1:0] seq_clear_seq,
    input  logic [NUM_SEQ-1:0] seq_failed,

    input logic [NUM_PORTS-1:0] kv_beat,

    input logic             append_start_valid,
    input logic [JOB_W-1:0] append_start_job,
    input logic             append_done_valid,
    input logic [JOB_W-1:0] append_done_job,
    input logic             append_committed,
    input logic [     31:0] append_saturations,
    input logic             append_failed_valid,
    input logic [JOB_W-1:0] append_failed_job,

    output logic irq
);

  logic enable;
  logic [ADDR_W-1:0] desc_base;
  logic [RING_SIZE_W-1:0] desc_size;
  logic [DESC_IDX_W-1:0] desc_prod;
  logic [DESC_IDX_W-1:0] desc_cons;
  logic [ADDR_W-1:0] cpl_base;
  logic [RING_SIZE_W-1:0] cpl_size;
  logic [DESC_IDX_W-1:0] cpl_prod;
  logic [DESC_IDX_W-1:0] cpl_cons;
  cfg_t cfg;
  logic idle;
  logic ring_reset;

  logic [IRQ_W-1:0] irq_enable;
  logic [COAL_COUNT_W-1:0] coal_count;
  logic [COAL_TIMER_W-1:0] coal_timer;
  logic [IRQ_W-1:0] irq_status;
  logic [IRQ_W-1:0] irq_clear;
  logic doorbell_error;

  logic abort_valid;
  logic [DESC_IDX_W-1:0] abort_index;
  logic abort_taken;
  logic err_clear;

  logic [JOB_W-1:0] status_job;
  job_status_t status_word;

  logic [NUM_COUNTERS-1:0][31:0] counters;
  status_e err_code;
  logic [DESC_IDX_W-1:0] err_desc;
  logic [ADDR_W-1:0] err_addr;

  logic alloc_valid;
  logic [DESC_IDX_W-1:0] alloc_desc;
  logic alloc_ready;
  logic [JOB_W-1:0] alloc_job;
  logic accept_valid;
  logic [JOB_W-1:0] accept_job;
  logic [31:0] accept_tag;
  logic [SEQ_W-1:0] accept_seq;
  logic finish_valid;
  logic [JOB_W-1:0] finish_job;
  status_e finish_status;
  logic [31:0] finish_tag;
  logic [ADDR_W-1:0] finish_addr;
  logic [SEQ_W-1:0] finish_seq;
  logic dispatch_valid;
  logic [JOB_W-1:0] dispatch_job;

  logic record_ready;
  logic [JOB_W-1:0] record_job;
  cpl_record_t record;
  logic record_take;

  logic done_valid;
  logic [JOB_W-1:0] done_job;
  status_e done_status;
  logic done_error;

  logic fail_valid;
  status_e fail_status;
  logic [DESC_IDX_W-1:0] fail_desc;
  logic [ADDR_W-1:0] fail_addr;

  // error reports are taken in the cycle they arrive
  logic [NUM_ERR_SRC-1:0] err_valid;
  logic [NUM_ERR_SRC-1:0][JOB_W-1:0] err_job;
  status_e [NUM_ERR_SRC-1:0] err_status;
  logic [NUM_ERR_SRC-1:0][ADDR_W-1:0] err_addr_in;

  for (genvar s = 0; s < NUM_ERR_SRC; s++) begin : g_err
    assign err[s].ready = rst_n;
    assign err_valid[s] = err[s].valid & rst_n;
    assign err_job[s] = err[s].job;
    assign err_status[s] = err[s].status;
    assign err_addr_in[s] = err[s].addr;
  end

  bza_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .axil(axil),
      .enable(enable),
      .desc_base(desc_base),
      .desc_size(desc_size),
      .desc_prod(desc_prod),
      .desc_cons(desc_cons),
      .cpl_base(cpl_base),
      .cpl_size(cpl_size),
      .cpl_prod(cpl_prod),
      .cpl_cons(cpl_cons),
      .cfg(cfg),
      .idle(idle),
      .ring_reset(ring_reset),
      .irq_enable(irq_enable),
      .coal_count(coal_count),
      .coal_timer(coal_timer),
      .irq_status(irq_status),
      .irq_clear(irq_clear),
      .doorbell_error(doorbell_error),
      .abort_valid(abort_valid),
      .abort_index(abort_index),
      .err_clear(err_clear),
      .seq_clear_valid(seq_clear_valid),
      .seq_clear_seq(seq_clear_seq),
      .seq_failed(seq_failed),
      .status_job(status_job),
      .status_word(status_word),
      .counters(counters),
      .err_code(err_code),
      .err_desc(err_desc),
      .err_addr(err_addr)
  );

  bza_desc_fetch u_desc_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .desc_base(desc_base),
      .desc_size(desc_size),
      .desc_prod(desc_prod),
      .desc_cons(desc_cons),
      .ring_reset(ring_reset),
      .cfg(cfg),
      .desc_rd(desc_rd),
      .alloc_valid(alloc_valid),
      .alloc_desc(alloc_desc),
      .alloc_ready(alloc_ready),
      .alloc_job(alloc_job),
      .job_kill(job_kill),
      .accept_valid(accept_valid),
      .accept_job(accept_job),
      .accept_tag(accept_tag),
      .accept_seq(accept_seq),
      .finish_valid(finish_valid),
      .finish_job(finish_job),
      .finish_status(finish_status),
      .finish_tag(finish_tag),
      .finish_addr(finish_addr),
      .finish_seq(finish_seq),
      .job_out(job_out),
      .dispatch_valid(dispatch_valid),
      .dispatch_job(dispatch_job)
  );

  bza_job_table u_job_table (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_desc(alloc_desc),
      .alloc_ready(alloc_ready),
      .alloc_job(alloc_job),
      .accept_valid(accept_valid),
      .accept_job(accept_job),
      .accept_tag(accept_tag),
      .accept_seq(accept_seq),
      .finish_valid(finish_valid),
      .finish_job(finish_job),
      .finish_status(finish_status),
      .finish_tag(finish_tag),
      .finish_addr(finish_addr),
      .finish_seq(finish_seq),
      .dispatch_valid(dispatch_valid),
      .dispatch_job(dispatch_job),
      .end_valid(job_end.valid & rst_n),
      .end_job(job_end.job),
      .end_status(job_end.status),
      .err_valid(err_valid),
      .err_job(err_job),
      .err_status(err_status),
      .err_addr(err_addr_in),
      .abort_valid(abort_valid),
      .abort_index(abort_index),
      .abort_taken(abort_taken),
      .append_start_valid(append_start_valid & rst_n),
      .append_start_job(append_start_job),
      .append_valid(append_done_valid & rst_n),
      .append_job(append_done_job),
      .append_committed(append_committed),
      .append_saturations(append_saturations),
      .append_failed_valid(append_failed_valid & rst_n),
      .append_failed_job(append_failed_job),
      .record_ready(record_ready),
      .record_job(record_job),
      .record(record),
      .record_take(record_take),
      .free_valid(done_valid),
      .free_job(done_job),
      .job_kill(job_kill),
      .job_dep(job_dep),
      .idle(idle),
      .status_job(status_job),
      .status_word(status_word),
      .fail_valid(fail_valid),
      .fail_status(fail_status),
      .fail_desc(fail_desc),
      .fail_addr(fail_addr)
  );

  bza_cpl_writer u_cpl_writer (
      .clk(clk),
      .rst_n(rst_n),
      .cpl_base(cpl_base),
      .cpl_size(cpl_size),
      .cpl_cons(cpl_cons),
      .cpl_prod(cpl_prod),
      .ring_reset(ring_reset),
      .record_ready(record_ready),
      .record_job(record_job),
      .record(record),
      .record_take(record_take),
      .cpl_wr(cpl_wr),
      .done_valid(done_valid),
      .done_job(done_job),
      .done_status(done_status),
      .done_error(done_error)
  );

  bza_irq u_irq (
      .clk(clk),
      .rst_n(rst_n),
      .done_valid(done_valid),
      .done_failed(done_status != ST_OK),
      .done_error(done_error),
      .doorbell_error(doorbell_error),
      .irq_enable(irq_enable),
      .irq_clear(irq_clear),
      .coal_count(coal_count),
      .coal_timer(coal_timer),
      .irq_status(irq_status),
      .irq(irq)
  );

  bza_stats u_stats (
      .clk(clk),
      .rst_n(rst_n),
      .record_valid(done_valid),
      .record_status(done_status),
      .kv_beat(kv_beat),
      .idle(idle),
      .saturation_valid(append_done_valid & rst_n),
      .saturations(append_saturations),
      .abort_taken(abort_taken),
      .fail_valid(fail_valid),
      .fail_status(fail_status),
      .fail_desc(fail_desc),
      .fail_addr(fail_addr),
      .err_clear(err_clear),
      .counters(counters),
      .err_code(err_code),
      .err_desc(err_desc),
      .err_addr(err_addr)
  );

endmodule
