rtl/cor_detect_pkg.sv
rtl/cor_detect_square.sv
rtl/cor_detect_power.sv
rtl/cor_detect_cross.sv
rtl/cor_detect_stokes_term.sv
rtl/cor_detect_context.sv
rtl/cor_detect.sv
rtl/cor_normalize_pkg.sv
rtl/cor_normalize_rsqrt.sv
rtl/cor_normalize_stats.sv
rtl/cor_normalize_mul.sv
rtl/cor_normalize_sk.sv
rtl/cor_normalize_sk_close.sv
rtl/cor_normalize_zero_dm.sv
rtl/cor_normalize_ring.sv
rtl/cor_normalize.sv
