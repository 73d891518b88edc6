[tasks]
prove prove_mode
cover cover_mode

[options]
prove_mode: mode prove
prove_mode: depth 12
cover_mode: mode cover
cover_mode: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL rtl/cor_pkg.sv rtl/cor_tree_pkg.sv stub/cor_ram_1r1w.sv rtl/cor_fifo.sv rtl/cor_dedisp_tree_add.sv common/cor_formal_start.sv cor_formal_halve.sv --top cor_formal_halve
prep -top cor_formal_halve

[files]
rtl ../../../rtl
common ../common
stub
cor_formal_halve.sv
