-f rtl/cor_regs.f
dv/tb/cor_tb_pkg.sv
dv/tests/regs/tb_regs.sv
