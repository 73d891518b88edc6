`verilator_config

// A package holds the constants of every build, and each build uses only part of them
lint_off -rule UNUSEDPARAM -file "rtl/*_pkg.sv"
lint_off -rule UNUSEDPARAM -file "rtl/asap7/cor_asap7_pkg.sv"
