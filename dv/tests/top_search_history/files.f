-f dv/tb/cor_tb.f
dv/tests/top_search_history/tb_top_search_history.sv
