[tasks]
write prove_mode write_side
read prove_mode read_side
write_cover cover_mode write_side
read_cover cover_mode read_side

[options]
prove_mode: mode prove
prove_mode: depth 6
cover_mode: mode cover
cover_mode: depth 10

[engines]
smtbmc bitwuzla

[script]
write_side: read_slang -D FORMAL rtl/cor_pkg.sv rtl/cor_mem_port.sv common/cor_formal_start.sv cor_formal_window.sv --top cor_formal_window -G WRITE_SIDE=1
read_side: read_slang -D FORMAL rtl/cor_pkg.sv rtl/cor_mem_port.sv common/cor_formal_start.sv cor_formal_window.sv --top cor_formal_window -G WRITE_SIDE=0
prep -top cor_formal_window

[files]
rtl ../../../rtl
common ../common
cor_formal_window.sv
