rtl/cor_pkg.sv
-f rtl/asap7/cor_asap7.f
rtl/cor_ram_1r1w.sv
rtl/cor_fifo.sv
-f rtl/cor_fft.f
dv/tests/fft/tb_fft.sv
