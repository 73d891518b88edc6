-f dv/tb/cor_tb.f
dv/tb/cor_tb_fft_probe.sv
dv/tests/top_cw_overflow/tb_top_cw_overflow.sv
