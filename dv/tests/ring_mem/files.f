rtl/cor_pkg.sv
-f rtl/asap7/cor_asap7.f
rtl/cor_ram_sp.sv
rtl/cor_ram_1r1w.sv
rtl/cor_fifo.sv
-f rtl/cor_stream.f
dv/tb/cor_tb_pkg.sv
dv/tb/cor_axi_mem_model.sv
dv/tests/ring_mem/tb_ring_mem.sv
