// Cover point binds of the engine, boxcar stage and pins

bind cor_dedisp_sched cor_cover_sched #(
    .CREDIT_W  (CREDIT_BITS),
    .CREDIT_MAX(CREDIT_LIMIT)
) u_cover_sched (
    .clk(clk),
    .rst_n(rst_n),
    .i_grant(grant),
    .i_fallback(!rr_found),
    .i_unequal(big_jobs_r[grant_inst] != '0),
    .i_fetch_bound(fetch_bound[grant_inst]),
    .i_credit(credit_r),
    .i_late_pay((late_pend_r & running & ~i_inst_restart) != '0)
);

bind cor_dedisp_accum cor_cover_accum u_cover_accum (
    .clk(clk),
    .rst_n(rst_n),
    .i_waiting((state_r == ST_IDLE) && bank_valid_r &&
               !(i_task_valid[cur_half_r] && !consumed_r[cur_half_r]))
);

bind cor_dedisp_delay cor_cover_fetch u_cover_fetch (
    .clk(clk),
    .rst_n(rst_n),
    .i_delay_max(prep_valid_r[PREP_STAGES-1] && (delay_hi_r == ENGINE_DELAY_W'(MAX_DELAY)))
);

bind cor_dedisp cor_cover_dedisp u_cover_dedisp (
    .clk(clk),
    .rst_n(rst_n),
    .i_restart(i_inst_restart),
    .i_fault(fault),
    .i_stale_done(done_valid && done_stale),
    .i_stale_inst(done.job.inst)
);

bind cor_boxcar_fetch cor_cover_record u_cover_record (
    .clk(clk),
    .rst_n(rst_n),
    .i_read_split((issue_r == ISSUE_SECOND) && req_taken),
    .i_prefetch_wait(pred_valid_r && pred_busy && (issue_r == ISSUE_IDLE) && !reset_pred)
);

bind cor_boxcar_writer cor_cover_writeback u_cover_writeback (
    .clk(clk),
    .rst_n(rst_n),
    .i_write_split((issue_r == ISSUE_SECOND) && req_taken)
);

bind cor_ring_walk cor_cover_walk u_cover_walk (
    .clk(clk),
    .rst_n(rst_n),
    .i_clipped(w2_live && first_r[w2_op_r.inst] && frame_after(
        w2_info_r.head_frame, span_start_r[w2_op_r.inst]
    )),
    .i_cut(q2_live && i_pin_holdable && !pin_room),
    .i_walking(walking_r),
    .i_ending(ending_r),
    .i_cursor(cursor_r),
    .i_closed_slots(i_closed_slots)
);

bind cor_ring_seq cor_cover_seq u_cover_seq (
    .clk(clk),
    .rst_n(rst_n),
    .i_meets_reservation(o_pin_done && res_valid_r && (q2_op_r.segment == res_seg_r)),
    .i_shared_pin(o_pin_done && i_pin_set && o_pinned[q2_op_r.segment] && !pins_r[q2_op_r.inst][q2_op_r.segment])
);
