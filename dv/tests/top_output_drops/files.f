-f dv/tb/cor_tb.f
dv/tests/top_output_drops/tb_top_output_drops.sv
