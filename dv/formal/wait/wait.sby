[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL rtl/cor_pkg.sv rtl/cor_dedisp_pkg.sv rtl/cor_tree_pkg.sv rtl/cor_dedisp_sched_desc.sv rtl/cor_dedisp_sched_tree.sv rtl/cor_dedisp_sched.sv common/cor_formal_start.sv cor_formal_wait.sv --top cor_formal_wait
prep -top cor_formal_wait

[files]
rtl ../../../rtl
common ../common
cor_formal_wait.sv
