-f rtl/cor_top.f
dv/tb/cor_tb_pkg.sv
dv/tb/cor_axi_mem_model.sv
dv/tb/cor_tb_adc_source.sv
dv/tb/cor_tb_axil_master.sv
dv/tb/cor_tb_stream_sink.sv
dv/tb/cor_tb_watchdog.sv
dv/tb/tb_top.sv
dv/tb/cor_tb_fft_probe.sv
dv/tb/cor_tb_history_watch.sv
dv/tb/cor_tb_level_watch.sv
dv/tb/cor_tb_dump_watch.sv
dv/tb/tb_main.sv
