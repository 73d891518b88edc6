rtl/cor_pkg.sv
rtl/cor_stokes_pkg.sv
rtl/cor_stokes_pack.sv
dv/tb/cor_tb_pkg.sv
dv/tb/cor_tb_watchdog.sv
dv/tests/stokes_round/tb_stokes_round.sv
