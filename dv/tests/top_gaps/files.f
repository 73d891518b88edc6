-f dv/tb/cor_tb.f
dv/tests/top_gaps/tb_top_gaps.sv
