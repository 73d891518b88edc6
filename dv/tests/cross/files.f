rtl/cor_pkg.sv
rtl/cor_detect_pkg.sv
rtl/cor_detect_square.sv
rtl/cor_detect_cross.sv
rtl/cor_detect_stokes_term.sv
dv/tb/cor_tb_pkg.sv
dv/tb/cor_tb_watchdog.sv
dv/tests/cross/tb_cross.sv
