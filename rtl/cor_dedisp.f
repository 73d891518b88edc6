rtl/cor_dedisp_pkg.sv
rtl/cor_tree_pkg.sv
rtl/cor_dedisp_window.sv
rtl/cor_dedisp_delay.sv
rtl/cor_dedisp_beat.sv
rtl/cor_dedisp_fetch.sv
rtl/cor_dedisp_sk.sv
rtl/cor_dedisp_accum.sv
rtl/cor_dedisp_drain.sv
rtl/cor_dedisp_sched_desc.sv
rtl/cor_dedisp_sched_tree.sv
rtl/cor_dedisp_sched.sv
rtl/cor_dedisp_tree_plan.sv
rtl/cor_dedisp_tree_issue.sv
rtl/cor_dedisp_tree_read.sv
rtl/cor_dedisp_tree_leaf.sv
rtl/cor_dedisp_tree_add.sv
rtl/cor_dedisp_tree_write.sv
rtl/cor_dedisp_tree.sv
rtl/cor_dedisp.sv
