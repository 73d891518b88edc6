-f dv/tb/cor_tb.f
dv/tests/top_mode_change/tb_top_mode_change.sv
