module bza_cover
  import bza_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic job_idle,
    input logic axil_awvalid,
    input logic axil_arvalid,

    input logic    done_valid,
    input status_e done_status,
    input logic    done_error,
    input logic    record_ready,
    input logic    record_room,
    input logic    record_take,
    input logic    record_phase_flip,
    input logic    record_abort_race,

    input logic desc_taken,
    input logic desc_slot_zero,
    input logic desc_first_pass,
    input logic doorbell_error,
    input logic table_full_wait,
    input logic abort_taken,

    input logic count_hit,
    input logic timer_hit,
    input logic count_above_one,

    input logic                     kill_send,
    input logic [NUM_PORTS-1:0]     port_full,
    input logic [NUM_PORTS-1:0]     error_last_beat,
    input logic                     max_moved,
    input logic                     combine_start,

    input logic                       append_take,
    input logic                       append_opens,
    input logic                       append_two_pages,
    input logic                       tail_scale_read,
    input logic                       saturated_beat,
    input logic [NUM_READ_CHECKS-1:0] read_hold,
    input logic                       write_hold
);

  // completion status at the write response of the record
  cp_status_ok: cover property (@(posedge clk) done_valid && done_status == ST_OK);
  cp_status_desc_invalid: cover property (@(posedge clk) done_valid && done_status == ST_DESC_INVALID);
  cp_status_table_fault: cover property (@(posedge clk) done_valid && done_status == ST_TABLE_FAULT);
  cp_status_scale_fault: cover property (@(posedge clk) done_valid && done_status == ST_SCALE_FAULT);
  cp_status_read_error: cover property (@(posedge clk) done_valid && done_status == ST_READ_ERROR);
  cp_status_write_error: cover property (@(posedge clk) done_valid && done_status == ST_WRITE_ERROR);
  cp_status_query_invalid: cover property (@(posedge clk) done_valid && done_status == ST_QUERY_INVALID);
  cp_status_aborted: cover property (@(posedge clk) done_valid && done_status == ST_ABORTED);
  cp_status_source_invalid: cover property (@(posedge clk) done_valid && done_status == ST_SOURCE_INVALID);
  cp_status_dependency: cover property (@(posedge clk) done_valid && done_status == ST_DEPENDENCY);

  // rings
  cp_cpl_ring_wrap: cover property (@(posedge clk) record_take && record_phase_flip);
  cp_cpl_ring_full: cover property (@(posedge clk) disable iff (!rst_n) record_ready && !record_room);
  cp_record_write_error: cover property (@(posedge clk) done_valid && done_error);
  cp_desc_ring_wrap: cover property (@(posedge clk) desc_taken && desc_slot_zero && !desc_first_pass);
  cp_doorbell_error: cover property (@(posedge clk) doorbell_error);
  cp_job_table_full: cover property (@(posedge clk) disable iff (!rst_n) table_full_wait);

  // interrupt coalescing
  cp_coalesce_count: cover property (@(posedge clk) disable iff (!rst_n) count_hit && count_above_one);
  cp_coalesce_timer: cover property (@(posedge clk) disable iff (!rst_n) timer_hit && !count_hit);

  // abort
  cp_abort_taken: cover property (@(posedge clk) disable iff (!rst_n) abort_taken);
  cp_abort_commit_race: cover property (@(posedge clk) disable iff (!rst_n) record_abort_race);

  // fetch and compute
  cp_kill_token: cover property (@(posedge clk) disable iff (!rst_n) kill_send);
  cp_port_full: cover property (@(posedge clk) disable iff (!rst_n) port_full != '0);
  cp_error_last_beat: cover property (@(posedge clk) disable iff (!rst_n) error_last_beat != '0);
  cp_max_moved: cover property (@(posedge clk) disable iff (!rst_n) max_moved);
  cp_combine: cover property (@(posedge clk) disable iff (!rst_n) combine_start);

  // append path
  cp_page_opened: cover property (@(posedge clk) disable iff (!rst_n) append_take && append_opens);
  cp_page_straddle: cover property (@(posedge clk) disable iff (!rst_n) append_take && append_two_pages);
  cp_tail_scale_read: cover property (@(posedge clk) disable iff (!rst_n) tail_scale_read);
  cp_saturated: cover property (@(posedge clk) disable iff (!rst_n) saturated_beat);

  // write tracker
  cp_read_held: cover property (@(posedge clk) disable iff (!rst_n) read_hold != '0);
  cp_kv_read_held: cover property (@(posedge clk) disable iff (!rst_n) read_hold[TRACK_CHECK_KV]);
  cp_write_held: cover property (@(posedge clk) disable iff (!rst_n) write_hold);

  // reset
  cp_reset_mid_traffic: cover property (@(posedge clk) $fell(rst_n) && !$past(job_idle));
  cp_access_after_reset: cover property (@(posedge clk) $rose(rst_n) && (axil_awvalid || axil_arvalid));

endmodule
