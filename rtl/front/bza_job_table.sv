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

    input logic                 finish_valid,
    input logic    [ JOB_W-1:0] finish_job,
    input status_e              finish_status,
    input logic    [      31:0] finish_tag,
    input logic    [ADDR_W-1:0] finish_addr,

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

    input logic             append_valid,
    input logic [JOB_W-1:0] append_job,
    input logic             append_committed,
    input logic [     31:0] append_saturations,

    output logic                    record_ready,
    output logic        [JOB_W-1:0] record_job,
    output cpl_record_t             record,
    input  logic                    record_take,

    input logic             free_valid,
    input logic [JOB_W-1:0] free_job,

    output logic [NUM_JOBS-1:0] job_kill,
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

  always_comb begin
    for (int j = 0; j < NUM_JOBS; j++) begin
      in_use[j] = state[j] != JS_FREE;
      status_ok[j] = status[j] == ST_OK;
      open[j] = in_use[j] && !recorded[j] && !(record_take && record_job == JOB_W'(j));
    end
  end

  assign job_kill = kill;
  assign idle = in_use == '0;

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
    end else begin
      for (int j = 0; j < NUM_JOBS; j++) begin
        if (free_valid && free_job == JOB_W'(j)) begin
          state[j] <= JS_FREE;
          kill[j] <= 1'b0;
          recorded[j] <= 1'b0;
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
          if (err_hit[j] || abort_hit[j]) begin
            kill[j] <= 1'b1;
          end
          if (record_take && record_job == JOB_W'(j)) begin
            recorded[j] <= 1'b1;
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
    end
  end

  // completion order, two ends may arrive in one cycle
  logic [JOB_W-1:0] order[NUM_JOBS];
  logic [JOB_W:0] order_head;
  logic [JOB_W:0] order_tail;
  logic [JOB_W:0] second_tail;

  assign second_tail = order_tail + (JOB_W + 1)'(end_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_head <= '0;
      order_tail <= '0;
    end else begin
      order_tail <= second_tail + (JOB_W + 1)'(finish_valid);
      if (record_take) begin
        order_head <= order_head + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (end_valid) begin
      order[order_tail[JOB_W-1:0]] <= end_job;
    end
    if (finish_valid) begin
      order[second_tail[JOB_W-1:0]] <= finish_job;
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
    record.committed = committed[record_job];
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
