bind bza_top bza_cover u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .job_idle(front.idle),
    .axil_awvalid(s_axil_awvalid),
    .axil_arvalid(s_axil_arvalid),
    .done_valid(front.u_cpl_writer.done_valid),
    .done_status(front.u_cpl_writer.done_status),
    .done_error(front.u_cpl_writer.done_error),
    .record_ready(front.u_cpl_writer.record_ready),
    .record_room(front.u_cpl_writer.room),
    .record_take(front.u_cpl_writer.record_take),
    .record_phase_flip(front.u_cpl_writer.write_slot == '0 && front.u_cpl_writer.write_index != '0),
    .record_abort_race(front.u_job_table.abort_valid && front.u_job_table.record_take &&
                       front.u_job_table.record.desc_index == front.u_job_table.abort_index),
    .desc_taken(front.u_desc_fetch.rsp_fire),
    .desc_slot_zero((front.u_desc_fetch.desc_cons & front.u_desc_fetch.ring_mask) == '0),
    .desc_first_pass(front.u_desc_fetch.desc_cons == '0),
    .doorbell_error(front.u_regs.doorbell_error),
    .table_full_wait(front.u_desc_fetch.enable && front.u_desc_fetch.announced > front.u_desc_fetch.ahead &&
                     !front.u_desc_fetch.alloc_ready),
    .abort_taken(front.u_job_table.abort_taken),
    .count_hit(front.u_irq.count_hit),
    .timer_hit(front.u_irq.timer_hit),
    .count_above_one(front.u_irq.threshold > 1),
    .kill_send(fetch.u_merge.kill_send),
    .port_full({int'(fetch.g_port[3].u_rdport.outstanding_q) == PORT_OUTSTANDING,
                int'(fetch.g_port[2].u_rdport.outstanding_q) == PORT_OUTSTANDING,
                int'(fetch.g_port[1].u_rdport.outstanding_q) == PORT_OUTSTANDING,
                int'(fetch.g_port[0].u_rdport.outstanding_q) == PORT_OUTSTANDING}),
    .error_last_beat({m_axi_rd3_rvalid && m_axi_rd3_rready && m_axi_rd3_rlast && m_axi_rd3_rresp[1],
                      m_axi_rd2_rvalid && m_axi_rd2_rready && m_axi_rd2_rlast && m_axi_rd2_rresp[1],
                      m_axi_rd1_rvalid && m_axi_rd1_rready && m_axi_rd1_rlast && m_axi_rd1_rresp[1],
                      m_axi_rd0_rvalid && m_axi_rd0_rready && m_axi_rd0_rlast && m_axi_rd0_rresp[1]}),
    .max_moved(compute.u_softmax.u_rows.in_valid && compute.u_softmax.u_rows.in_live[0] &&
               !compute.u_softmax.u_rows.start[0] &&
               compute.u_softmax.u_rows.ceiling[0] > compute.u_softmax.u_rows.max_q[0]),
    .combine_start(wb.comb_start)
);
