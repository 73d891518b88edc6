rtl/cor_pkg.sv
-f rtl/asap7/cor_asap7.f
rtl/cor_ram_1r1w.sv
rtl/cor_ring_pkg.sv
rtl/cor_ring_dump_out.sv
rtl/cor_ring_dump.sv
dv/tests/ring_dump/tb_ring_dump.sv
