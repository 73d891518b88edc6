# Coriander-FRB timing constraints (ASAP7 units: ps, fF)

set clock_period 2222
set input_delay_max 600
set input_delay_min 50
set output_delay_max 600
set output_delay_min 20

# Clock
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 40 [get_clocks clk]

# Data ports
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_n]]
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]

# The reset net has no buffer tree before placement, so its fanout would fail
# setup by far. Its timing is taken from the routed design instead.
set_false_path -from [get_ports rst_n]
