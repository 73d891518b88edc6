-f dv/tb/cor_tb.f
dv/tests/top_ring_fault/tb_top_ring_fault.sv
