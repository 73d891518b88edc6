rtl/cor_pkg.sv
-f rtl/asap7/cor_asap7.f
rtl/cor_ram_sp.sv
-f rtl/cor_dedisp.f
dv/tb/cor_tb_pkg.sv
dv/tests/dedisp/tb_dedisp.sv
