rtl/cor_pkg.sv
-f rtl/asap7/cor_asap7.f
rtl/cor_ram_sp.sv
rtl/cor_ram_1r1w.sv
rtl/cor_mem_port.sv
rtl/cor_mem.sv
dv/tests/mem_fault/tb_mem_fault.sv
