[tasks]
write
read

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
write: read_slang -D FORMAL rtl/cor_pkg.sv rtl/cor_mem_port.sv cor_formal_window.sv --top cor_formal_window -G WRITE_SIDE=1
read: read_slang -D FORMAL rtl/cor_pkg.sv rtl/cor_mem_port.sv cor_formal_window.sv --top cor_formal_window -G WRITE_SIDE=0
prep -top cor_formal_window

[files]
rtl ../../../rtl
cor_formal_window.sv
