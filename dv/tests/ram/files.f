-f rtl/asap7/cor_asap7.f
rtl/cor_ram_sp.sv
rtl/cor_ram_1r1w.sv
dv/tests/ram/tb_ram_sp_unit.sv
dv/tests/ram/tb_ram_1r1w_unit.sv
dv/tests/ram/tb_ram.sv
