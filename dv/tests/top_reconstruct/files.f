-f dv/tb/cor_tb.f
dv/tests/top_reconstruct/tb_top_reconstruct.sv
