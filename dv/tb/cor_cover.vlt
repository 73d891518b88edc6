`verilator_config

// Count no coverage in the testbench and the macro models
coverage_off -file "dv/tests/*"
coverage_off -file "dv/tb/tb_*"
coverage_off -file "dv/tb/cor_tb_*"
coverage_off -file "dv/tb/cor_axi_mem_model.sv"
coverage_off -file "rtl/asap7/*"
