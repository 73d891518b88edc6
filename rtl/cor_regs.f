rtl/cor_pkg.sv
rtl/cor_tree_pkg.sv
rtl/cor_regs_pkg.sv
rtl/cor_regs_counter.sv
rtl/cor_regs_divider.sv
rtl/cor_regs_axil.sv
rtl/cor_regs_inst.sv
rtl/cor_regs_admit_scan.sv
rtl/cor_regs_admit_tree.sv
rtl/cor_regs_admit.sv
rtl/cor_regs_global.sv
rtl/cor_regs.sv
