rtl/cor_pkg.sv
rtl/cor_regs_pkg.sv
-f rtl/asap7/cor_asap7.f
rtl/cor_ram_sp.sv
rtl/cor_ram_1r1w.sv
rtl/cor_fifo.sv
-f rtl/cor_front.f
-f rtl/cor_fft.f
-f rtl/cor_stream.f
-f rtl/cor_regs.f
-f rtl/cor_detect.f
-f rtl/cor_dedisp.f
-f rtl/cor_boxcar.f
-f rtl/cor_stokes.f
rtl/cor_top_checks.sv
rtl/cor_top.sv
