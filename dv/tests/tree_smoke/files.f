-f rtl/asap7/cor_asap7.f
rtl/cor_pkg.sv
rtl/cor_dedisp_pkg.sv
rtl/cor_tree_pkg.sv
rtl/cor_ram_sp.sv
rtl/cor_ram_1r1w.sv
rtl/cor_fifo.sv
rtl/cor_dedisp_tree_plan.sv
rtl/cor_dedisp_tree_issue.sv
rtl/cor_dedisp_tree_read.sv
rtl/cor_dedisp_tree_leaf.sv
rtl/cor_dedisp_tree_add.sv
rtl/cor_dedisp_tree_write.sv
rtl/cor_dedisp_tree.sv
dv/tb/cor_tb_pkg.sv
dv/tb/cor_tb_mem_pkg.sv
dv/tb/cor_tb_mem_client.sv
dv/tests/tree_smoke/tb_tree_smoke.sv
