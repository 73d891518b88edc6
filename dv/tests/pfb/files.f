rtl/cor_pkg.sv
-f rtl/asap7/cor_asap7.f
rtl/cor_ram_sp.sv
-f rtl/cor_front.f
dv/tests/pfb/tb_pfb.sv
