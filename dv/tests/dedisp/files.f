rtl/cor_pkg.sv
-f rtl/asap7/cor_asap7.f
rtl/cor_ram_sp.sv
rtl/cor_ram_1r1w.sv
rtl/cor_fifo.sv
-f rtl/cor_dedisp.f
dv/tb/cor_tb_pkg.sv
dv/tb/cor_tb_mem_pkg.sv
dv/tb/cor_tb_mem_client.sv
dv/tests/dedisp/tb_dedisp.sv
