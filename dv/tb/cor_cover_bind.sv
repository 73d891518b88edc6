// Cover point binds

bind cor_regs_inst cor_cover_inst u_cover_inst (
    .clk(clk),
    .rst_n(rst_n),
    .i_state(state_r),
    .i_accept(accept),
    .i_fault_taken(fault_taken),
    .i_stop_taken(stop_taken),
    .i_clear_taken(clear_taken),
    .i_commit_done(i_commit_done),
    .i_commit_accept(i_commit_accept),
    .i_commit_result(i_commit_result),
    .i_busy_refuse(busy_refuse),
    .i_status_w1c(i_wr_valid && (i_wr_offset == cor_regs_pkg::INST_IRQ_STATUS)),
    .i_w1c_mask(i_wr_data[5:0]),
    .i_irq_set(irq_set),
    .i_pop_cmd(pop_cmd),
    .i_cand_level(cand_level_r)
);

bind cor_regs cor_cover_global u_cover_global (
    .clk(clk),
    .rst_n(rst_n),
    .i_chan_busy_refuse(u_global.chan_busy_refuse),
    .i_chan_done(u_global.i_chan_done),
    .i_ring_done(u_global.i_ring_done),
    .i_admit_accept(u_global.i_admit_accept),
    .i_admit_result(u_global.i_admit_result),
    .i_write_held((u_axil.aw_count_r != '0) && (u_axil.w_count_r != '0) && u_axil.i_wr_hold),
    .i_coef_word(u_global.i_wr_word == cor_regs_pkg::REG_COEF_DATA),
    .i_table_word((u_global.i_wr_word == cor_regs_pkg::REG_GAIN_DATA) ||
                  (u_global.i_wr_word == cor_regs_pkg::REG_DELAY_DATA)),
    .i_table_hold(u_global.table_hold),
    .i_active_wait(u_global.active_wait_r),
    .i_delay_word(u_global.i_wr_word == cor_regs_pkg::REG_DELAY_DATA),
    .i_engine_hold(u_global.i_delay_hold),
    .i_status_w1c(u_global.i_wr_valid && (u_global.i_wr_word == cor_regs_pkg::REG_IRQ_STATUS)),
    .i_w1c_mask(u_global.i_wr_data[7:0]),
    .i_irq_set(u_global.irq_set),
    .i_queue_push(u_admit.i_push_valid),
    .i_queue_pop(u_admit.pop),
    .i_queue_count(u_admit.count_r)
);

bind cor_regs_axil cor_cover_axil u_cover_axil (
    .clk(clk),
    .rst_n(rst_n),
    .i_access(i_s_axil_awvalid || i_s_axil_arvalid)
);

bind cor_ingest cor_cover_ingest u_cover_ingest (
    .clk(clk),
    .rst_n(rst_n),
    .i_accept(accept),
    .i_started(started_r),
    .i_mode(mode_r),
    .i_switch(switch_now || switch_at_end),
    .i_switch_mode(i_switch_mode),
    .i_switch_now(switch_now),
    .i_gap(gap),
    .i_row_start(beat_r == '0),
    .i_onepol_event(o_onepol_event)
);

bind cor_pfb cor_cover_pfb u_cover_pfb (
    .clk  (clk),
    .rst_n(rst_n),
    .i_sat(o_pfb_sat_count != '0)
);

bind cor_fft cor_cover_fft u_cover_fft (
    .clk(clk),
    .rst_n(rst_n),
    .i_sat_stage(o_sat_stage)
);

bind cor_requant cor_cover_requant u_cover_requant (
    .clk(clk),
    .rst_n(rst_n),
    .i_sat(o_req_sat_count != '0),
    .i_frame_start(o_req_valid && o_req.sof),
    .i_admit(admit_now),
    .i_fits_exactly((fifo_level + frame_beats) == FIFO_LEVEL_W'(FIFO_DEPTH)),
    .i_drop_event(o_frame_drop_event)
);

bind cor_ring_writer cor_cover_ring u_cover_ring (
    .clk(clk),
    .rst_n(rst_n),
    .i_drop_event(o_ring_drop_event),
    .i_epoch_close(sof_switch && take && res_valid_r && (offset_r != seg_bytes)),
    .i_stop_close(stop_now && (offset_r != '0) && (offset_r != seg_bytes)),
    .i_wrap(move && (res_seg_r == '0) && (cur_seg_r != '0))
);

bind cor_mem cor_cover_mem u_cover_mem (
    .clk(clk),
    .rst_n(rst_n),
    .i_wr_resp_valid(o_wr_resp_valid),
    .i_wr_resp_err(o_wr_resp_err),
    .i_rd_data_valid(o_rd_data_valid),
    .i_rd_err(o_rd_err),
    .i_owner_fault(o_owner_fault),
    .i_owner_fault_cause(o_owner_fault_cause),
    .i_traffic(o_m_axi_awvalid || o_m_axi_wvalid || o_m_axi_arvalid || i_m_axi_rvalid || i_m_axi_bvalid)
);

bind cor_sifter_queue cor_cover_queue u_cover_queue (
    .clk(clk),
    .rst_n(rst_n),
    .i_push(i_push),
    .i_pop(i_pop),
    .i_empty(o_level == '0),
    .i_full(fifo_level == FULL_LEVEL)
);

bind cor_sifter cor_cover_sifter u_cover_sifter (
    .clk(clk),
    .rst_n(rst_n),
    .i_quota_drop_event(o_quota_drop_event),
    .i_queue_drop_event(o_queue_drop_event)
);

bind cor_ring_dump cor_cover_dump u_cover_dump (
    .clk(clk),
    .rst_n(rst_n),
    .i_stall(o_dump_tvalid && !i_dump_tready)
);

bind cor_ring_trig cor_cover_trig u_cover_trig (
    .clk(clk),
    .rst_n(rst_n),
    .i_refused_event(o_refused_event),
    .i_refuse_reason(o_refuse_reason)
);

bind cor_normalize_ring cor_cover_overrun u_cover_overrun (
    .clk(clk),
    .rst_n(rst_n),
    .i_overrun(overrun)
);
