-f rtl/asap7/cor_asap7.f
rtl/cor_ram_1r1w.sv
rtl/cor_fifo.sv
dv/tests/fifo/tb_fifo_unit.sv
dv/tests/fifo/tb_fifo.sv
