[tasks]
prove
limit limit_files
limit_cover limit_files

[options]
prove: mode prove
limit: mode prove
limit: depth 4
limit_cover: mode cover
limit_cover: depth 12

[engines]
prove: abc pdr
limit: smtbmc bitwuzla
limit_cover: smtbmc bitwuzla

[script]
prove: read_slang -D FORMAL rtl/cor_pkg.sv rtl/cor_dedisp_pkg.sv rtl/cor_tree_pkg.sv rtl/cor_dedisp_sched_desc.sv rtl/cor_dedisp_sched_tree.sv rtl/cor_dedisp_sched.sv common/cor_formal_start.sv cor_formal_wait.sv --top cor_formal_wait
prove: prep -top cor_formal_wait
limit_files: read_slang -D FORMAL rtl/cor_pkg.sv rtl/cor_tree_pkg.sv -f rtl/asap7/cor_asap7.f rtl/cor_ram_1r1w.sv rtl/cor_fifo.sv rtl/cor_dedisp_tree_plan.sv common/cor_formal_start.sv cor_formal_limit.sv --top cor_formal_limit
limit_files: prep -top cor_formal_limit

[files]
rtl ../../../rtl
common ../common
cor_formal_wait.sv
cor_formal_limit.sv
