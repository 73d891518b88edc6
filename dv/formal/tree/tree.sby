[tasks]
prove table_4 induction
prove_shipped table_16 induction
cover table_4

[options]
induction: mode prove
induction: depth 4
cover: mode cover
cover: depth 10

[engines]
induction: smtbmc bitwuzla
cover: smtbmc yices

[script]
table_4: read_slang -D FORMAL -D COR_TREE_TABLE_DEPTH=4 rtl/cor_pkg.sv rtl/cor_tree_pkg.sv -f rtl/asap7/cor_asap7.f rtl/cor_ram_1r1w.sv rtl/cor_fifo.sv rtl/cor_dedisp_tree_issue.sv rtl/cor_dedisp_tree_write.sv common/cor_formal_start.sv cor_formal_tree.sv --top cor_formal_tree
table_16: read_slang -D FORMAL -D COR_TREE_TABLE_DEPTH=16 rtl/cor_pkg.sv rtl/cor_tree_pkg.sv -f rtl/asap7/cor_asap7.f rtl/cor_ram_1r1w.sv rtl/cor_fifo.sv rtl/cor_dedisp_tree_issue.sv rtl/cor_dedisp_tree_write.sv common/cor_formal_start.sv cor_formal_tree.sv --top cor_formal_tree
prep -top cor_formal_tree

[files]
rtl ../../../rtl
common ../common
cor_formal_tree.sv
