-f dv/tb/cor_tb.f
dv/tb/cor_tb_fft_probe.sv
dv/tests/top_chan_accuracy/tb_top_chan_accuracy.sv
