-f dv/tb/cor_tb.f
dv/tests/top_reset/tb_top_reset.sv
