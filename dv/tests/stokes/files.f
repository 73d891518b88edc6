rtl/cor_pkg.sv
-f rtl/asap7/cor_asap7.f
rtl/cor_ram_1r1w.sv
-f rtl/cor_stokes.f
dv/tb/cor_tb_pkg.sv
dv/tb/cor_tb_watchdog.sv
dv/tests/stokes/tb_stokes.sv
