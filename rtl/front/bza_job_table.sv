module bza_job_table
  import bza_pkg::*;
  import bza_front_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  alloc_valid,
    input  logic [DESC_IDX_W-1:0] alloc_desc,
    output logic                  alloc_ready,
    output logic [     JOB_W-1:0] alloc_job,

    input logic             accept_valid,
    input logic [JOB_W-1:0] accept_job,
    input logic [     31:0] accept_tag,
    input logic [SEQ_W-1:0] accept_seq,

    input logic                 finish_valid,
    input logic    [ JOB_W-1:0] finish_job,
    input status_e              finish_status,
    input logic    [      31:0] finish_tag,
    input logic    [ADDR_W-1:0] finish_addr,
    input logic    [ SEQ_W-1:0] finish_seq,

    input logic             dispatch_valid,
    input logic [JOB_W-1:0] dispatch_job,

    input logic                end_valid,
    input logic    [JOB_W-1:0] end_job,
    input status_e             end_status,

    input logic    [NUM_ERR_SRC-1:0]             err_valid,
    input logic    [NUM_ERR_SRC-1:0][ JOB_W-1:0] err_job,
    input status_e [NUM_ERR_SRC-1:0]             err_status,
    input logic    [NUM_ERR_SRC-1:0][ADDR_W-1:0] err_addr,

    input  logic                  abort_valid,
    input  logic [DESC_IDX_W-1:0] abort_index,
    output logic                  abort_taken,

    input logic             append_start_valid,
    input logic [JOB_W-1:0] append_start_job,
    input logic             append_valid,
    input logic [JOB_W-1:0] append_job,
    input logic             append_committed,
    input logic [     31:0] append_saturations,
    input logic             append_failed_valid,
    input logic [JOB_W-1:0] append_failed_job,

    output logic                    record_ready,
    output logic        [JOB_W-1:0] record_job,
    output cpl_record_t             record,
    input  logic                    record_take,

    input logic             free_valid,
    input logic [JOB_W-1:0] free_job,

    output logic [NUM_JOBS-1:0] job_kill,
    output logic [NUM_JOBS-1:0] job_dep,
    output logic                idle,

    input  logic        [JOB_W-1:0] status_job,
    output job_status_t             status_word,

    output logic                     fail_valid,
    output status_e                  fail_status,
    output logic    [DESC_IDX_W-1:0] fail_desc,
    output logic    [    ADDR_W-1:0] fail_addr
);

  // status reports, in priority order
  localparam int unsigned REPORT_FINISH = NUM_ERR_SRC;
  localparam int unsigned REPORT_END = NUM_ERR_SRC + 1;
  localparam int unsigned NUM_REPORTS = NUM_ERR_SRC + 2;

  job_state_e state[NUM_JOBS];
  logic [DESC_IDX_W-1:0] desc_index[NUM_JOBS];
  logic [31:0] tag[NUM_JOBS];
  status_e status[NUM_JOBS];
  logic [NUM_JOBS-1:0] committed;
  logic [31:0] saturations[NUM_JOBS];
  logic [NUM_JOBS-1:0] recorded;
  logic [NUM_JOBS-1:0] kill;
  logic [NUM_JOBS-1:0] in_use;
  logic [NUM_JOBS-1:0] open;
  logic [NUM_JOBS-1:0] status_ok;

  // sequence order and append state
  logic [SEQ_W-1:0] seq[NUM_JOBS];
  logic [JOB_W-1:0] pred[NUM_JOBS];
  logic [NUM_JOBS-1:0] seq_known;
  logic [NUM_JOBS-1:0] tail;
  logic [NUM_JOBS-1:0] pred_valid;
  logic [NUM_JOBS-1:0] append_wait;
  logic [NUM_JOBS-1:0] waiting;
  logic [NUM_JOBS-1:0] dep;

  always_comb begin
    for (int j = 0; j < NUM_JOBS; j++) begin
      in_use[j] = state[j] != JS_FREE;
      status_ok[j] = status[j] == ST_OK;
      open[j] = in_use[j] && !recorded[j] && !(record_take && record_job == JOB_W'(j));
    end
  end

  assign job_kill = kill;
  assign job_dep = dep;
  assign idle = in_use == '0;

  // A job's sequence is known when its descriptor is validated or finished, which happens in
  // descriptor order. Each job links to the youngest earlier job of its sequence that has no
  // record yet, and its record waits until that job's record is taken.
  logic order_valid;
  logic [JOB_W-1:0] order_job;
  logic [SEQ_W-1:0] order_seq;
  logic [NUM_JOBS-1:0] tail_hit;
  logic link_valid;
  logic [JOB_W-1:0] link_job;

  assign order_valid = accept_valid || (finish_valid && finish_status != ST_READ_ERROR);
  assign order_job   = accept_valid ? accept_job : finish_job;
  assign order_seq   = accept_valid ? accept_seq : finish_seq;

  always_comb begin
    link_job = '0;
    for (int j = 0; j < NUM_JOBS; j++) begin
      tail_hit[j] = order_valid && tail[j] && open[j] && seq[j] == order_seq;
      if (tail_hit[j]) begin
        link_job = link_job | JOB_W'(j);
      end
    end
    link_valid = tail_hit != '0;
  end

  // released by the record of the linked job
  logic [NUM_JOBS-1:0] pred_done;

  always_comb begin
    for (int j = 0; j < NUM_JOBS; j++) begin
      pred_done[j] = record_take && pred_valid[j] && pred[j] == record_job;
    end
  end

  // ended jobs that wait for an append or an earlier record
  logic end_push;
  logic finish_push;
  logic [NUM_JOBS-1:0] late_ready;
  logic [NUM_JOBS-1:0] late_pick;
  logic late_push;
  logic [JOB_W-1:0] late_job;

  assign end_push = end_valid && !append_wait[end_job] && !pred_valid[end_job];
  assign finish_push = finish_valid && !link_valid;

  always_comb begin
    late_ready = waiting & ~append_wait & ~pred_valid;
    late_pick  = late_ready & ~(late_ready - NUM_JOBS'(1));
    late_job   = '0;
    for (int j = 0; j < NUM_JOBS; j++) begin
      if (late_pick[j]) begin
        late_job = late_job | JOB_W'(j);
      end
    end
  end

  assign late_push = late_ready != '0;

  // dependency marks, one cycle to look up the failed job and one to compare
  logic mark_valid;
  logic mark_known;
  logic [SEQ_W-1:0] mark_seq;
  logic [DESC_IDX_W-1:0] mark_desc;
  logic [NUM_JOBS-1:0] dep_hit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_valid <= 1'b0;
    end else begin
      mark_valid <= append_failed_valid;
    end
  end

  always_ff @(posedge clk) begin
    mark_known <= seq_known[append_failed_job];
    mark_seq   <= seq[append_failed_job];
    mark_desc  <= desc_index[append_failed_job];
  end

  always_comb begin
    for (int j = 0; j < NUM_JOBS; j++) begin
      logic [DESC_IDX_W-1:0] distance;
      logic same_seq;
      distance = desc_index[j] - mark_desc;
      same_seq = (seq_known[j] && seq[j] == mark_seq) ||
          (order_valid && order_job == JOB_W'(j) && order_seq == mark_seq);
      dep_hit[j] = mark_valid && mark_known && open[j] && same_seq && distance != '0 &&
          !distance[DESC_IDX_W-1];
    end
  end

  // first free entry
  always_comb begin
    alloc_ready = 1'b0;
    alloc_job   = '0;
    for (int j = NUM_JOBS - 1; j >= 0; j--) begin
      if (!in_use[j]) begin
        alloc_ready = 1'b1;
        alloc_job   = JOB_W'(j);
      end
    end
  end

  logic [NUM_REPORTS-1:0] report_valid;
  logic [NUM_REPORTS-1:0][JOB_W-1:0] report_job;
  status_e [NUM_REPORTS-1:0] report_status;
  logic [NUM_REPORTS-1:0][ADDR_W-1:0] report_addr;

  always_comb begin
    for (int s = 0; s < NUM_ERR_SRC; s++) begin
      report_valid[s] = err_valid[s];
      report_job[s] = err_job[s];
      report_status[s] = err_status[s];
      report_addr[s] = err_addr[s];
    end
    report_valid[REPORT_FINISH] = finish_valid;
    report_job[REPORT_FINISH] = finish_job;
    report_status[REPORT_FINISH] = finish_status;
    report_addr[REPORT_FINISH] = finish_addr;
    report_valid[REPORT_END] = end_valid;
    report_job[REPORT_END] = end_job;
    report_status[REPORT_END] = end_status;
    report_addr[REPORT_END] = '0;
  end

  // aborts take effect up to the cycle before the record is selected
  logic [NUM_JOBS-1:0] abort_hit;

  always_comb begin
    for (int j = 0; j < NUM_JOBS; j++) begin
      abort_hit[j] = abort_valid && open[j] && desc_index[j] == abort_index;
    end
  end

  assign abort_taken = abort_hit != '0;

  // first failure of each entry
  status_e new_status[NUM_JOBS];
  logic [NUM_JOBS-1:0] err_hit;

  always_comb begin
    for (int j = 0; j < NUM_JOBS; j++) begin
      new_status[j] = ST_OK;
      err_hit[j] = 1'b0;
      for (int s = 0; s < NUM_REPORTS; s++) begin
        if (report_valid[s] && report_job[s] == JOB_W'(j) && open[j]) begin
          if (new_status[j] == ST_OK) begin
            new_status[j] = report_status[s];
          end
          if (s < NUM_ERR_SRC) begin
            err_hit[j] = 1'b1;
          end
        end
      end
      if (new_status[j] == ST_OK && abort_hit[j]) begin
        new_status[j] = ST_ABORTED;
      end
      if (new_status[j] == ST_OK && dep_hit[j]) begin
        new_status[j] = ST_DEPENDENCY;
      end
    end
  end

  // entry update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 0; j < NUM_JOBS; j++) begin
        state[j] <= JS_FREE;
      end
      kill <= '0;
      recorded <= '0;
      seq_known <= '0;
      tail <= '0;
      pred_valid <= '0;
      append_wait <= '0;
      waiting <= '0;
      dep <= '0;
    end else begin
      for (int j = 0; j < NUM_JOBS; j++) begin
        if (free_valid && free_job == JOB_W'(j)) begin
          state[j] <= JS_FREE;
          kill[j] <= 1'b0;
          recorded[j] <= 1'b0;
          seq_known[j] <= 1'b0;
          tail[j] <= 1'b0;
          pred_valid[j] <= 1'b0;
          append_wait[j] <= 1'b0;
          waiting[j] <= 1'b0;
          dep[j] <= 1'b0;
        end else begin
          if (alloc_valid && alloc_job == JOB_W'(j)) begin
            state[j] <= JS_QUEUED;
          end
          if (dispatch_valid && dispatch_job == JOB_W'(j)) begin
            state[j] <= JS_RUNNING;
          end
          if ((finish_valid && finish_job == JOB_W'(j)) || (end_valid && end_job == JOB_W'(j))) begin
            state[j] <= JS_DONE;
          end
          if (err_hit[j] || abort_hit[j] || dep_hit[j]) begin
            kill[j] <= 1'b1;
          end
          if (dep_hit[j]) begin
            dep[j] <= 1'b1;
          end
          if (record_take && record_job == JOB_W'(j)) begin
            recorded[j] <= 1'b1;
            tail[j] <= 1'b0;
          end

          if (order_valid && order_job == JOB_W'(j)) begin
            seq_known[j] <= 1'b1;
            tail[j] <= 1'b1;
            pred_valid[j] <= link_valid;
          end else begin
            if (tail_hit[j]) begin
              tail[j] <= 1'b0;
            end
            if (pred_done[j]) begin
              pred_valid[j] <= 1'b0;
            end
          end

          if (append_valid && append_job == JOB_W'(j)) begin
            append_wait[j] <= 1'b0;
          end else if (append_start_valid && append_start_job == JOB_W'(j) && in_use[j]) begin
            append_wait[j] <= 1'b1;
          end

          if ((end_valid && end_job == JOB_W'(j) && !end_push) ||
              (finish_valid && finish_job == JOB_W'(j) && !finish_push)) begin
            waiting[j] <= 1'b1;
          end else if (late_pick[j]) begin
            waiting[j] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < NUM_JOBS; j++) begin
      if (alloc_valid && alloc_job == JOB_W'(j)) begin
        desc_index[j] <= alloc_desc;
        tag[j] <= '0;
        status[j] <= ST_OK;
        committed[j] <= 1'b0;
        saturations[j] <= '0;
      end else begin
        if (status_ok[j] && new_status[j] != ST_OK) begin
          status[j] <= new_status[j];
        end
        if (accept_valid && accept_job == JOB_W'(j)) begin
          tag[j] <= accept_tag;
        end
        if (finish_valid && finish_job == JOB_W'(j)) begin
          tag[j] <= finish_tag;
        end
        if (append_valid && append_job == JOB_W'(j) && open[j]) begin
          committed[j]   <= append_committed;
          saturations[j] <= append_saturations;
        end
      end
      if (order_valid && order_job == JOB_W'(j)) begin
        seq[j]  <= order_seq;
        pred[j] <= link_job;
      end
    end
  end

  // record order, up to three jobs become ready in one cycle
  logic [JOB_W-1:0] order[NUM_JOBS];
  logic [JOB_W:0] order_head;
  logic [JOB_W:0] order_tail;
  logic [JOB_W:0] second_tail;
  logic [JOB_W:0] third_tail;

  assign second_tail = order_tail + (JOB_W + 1)'(end_push);
  assign third_tail  = second_tail + (JOB_W + 1)'(finish_push);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_head <= '0;
      order_tail <= '0;
    end else begin
      order_tail <= third_tail + (JOB_W + 1)'(late_push);
      if (record_take) begin
        order_head <= order_head + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (end_push) begin
      order[order_tail[JOB_W-1:0]] <= end_job;
    end
    if (finish_push) begin
      order[second_tail[JOB_W-1:0]] <= finish_job;
    end
    if (late_push) begin
      order[third_tail[JOB_W-1:0]] <= late_job;
    end
  end

  assign record_ready = order_head != order_tail;
  assign record_job   = order[order_head[JOB_W-1:0]];

  always_comb begin
    record.zero = '0;
    record.saturations = saturations[record_job];
    record.tag = tag[record_job];
    record.phase = 1'b0;
    record.reserved = '0;
    record.committed = committed[record_job] && !dep[record_job];
    record.status = status[record_job];
    record.desc_index = desc_index[record_job];
  end

  // status window, zero for a free entry
  always_comb begin
    status_word = '0;
    if (in_use[status_job]) begin
      status_word.in_use = 1'b1;
      status_word.state  = state[status_job];
      if (kill[status_job] && state[status_job] inside {JS_QUEUED, JS_RUNNING}) begin
        status_word.state = JS_ENDING;
      end
      status_word.status = status[status_job];
      status_word.desc_index = desc_index[status_job];
    end
  end

  // first failure this cycle, for the error log
  always_comb begin
    fail_valid  = 1'b0;
    fail_status = ST_OK;
    fail_desc   = '0;
    fail_addr   = '0;
    for (int s = NUM_REPORTS - 1; s >= 0; s--) begin
      if (report_valid[s] && report_status[s] != ST_OK && open[report_job[s]] &&
          status_ok[report_job[s]]) begin
        fail_valid  = 1'b1;
        fail_status = report_status[s];
        fail_desc   = desc_index[report_job[s]];
        fail_addr   = report_addr[s];
      end
    end
    if (!fail_valid && (abort_hit & status_ok) != '0) begin
      fail_valid  = 1'b1;
      fail_status = ST_ABORTED;
      fail_desc   = abort_index;
    end
  end

endmodule
