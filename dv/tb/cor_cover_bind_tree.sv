// Cover point binds of the tree executor

bind cor_dedisp_tree_plan cor_cover_tree_plan u_cover_tree_plan (
    .clk(clk),
    .rst_n(rst_n),
    .i_fault_valid(o_plan_fault_valid),
    .i_fault_rule(o_plan_fault.rule),
    .i_limit_stop(job_limit && !job_done),
    .i_charge(job_r.charge),
    .i_done_end(job_end && job_done && !job_killed),
    .i_entries(job_r.entries),
    .i_roots(job_r.roots),
    .i_last_of_block(job_r.last_of_block)
);

bind cor_dedisp_tree_issue cor_cover_tree_issue u_cover_tree_issue (
    .clk(clk),
    .rst_n(rst_n),
    .i_read_held((state_r == ST_GO) && !entry_stale && hit_r),
    .i_leaf_before_start(go && !entry_r.entry.src_b.is_row && (zero_limit_r != '0))
);

bind cor_dedisp_tree_add cor_cover_tree_add u_cover_tree_add (
    .clk(clk),
    .rst_n(rst_n),
    .i_halved_sat(valid_r[5] && item_r[5].flight.halve && (sat_r != '0))
);
