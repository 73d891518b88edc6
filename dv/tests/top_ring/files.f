-f dv/tb/cor_tb.f
dv/tests/top_ring/tb_top_ring.sv
