-f dv/tb/cor_tb.f
dv/tests/top_smoke/tb_top_smoke.sv
