# Coriander-FRB timing constraints (ASAP7 units: ps, fF)

set clock_period 2222
set input_delay_max 600
set input_delay_min 50
set output_delay_max 600
set output_delay_min 20

# Clock
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 40 [get_clocks clk]

# Data ports and reset
#
# In layout the input and output delays count from the clock arrival at one
# register of the unit (the first clock pin by name) rather than from the
# ideal edge. The registers that launch these inputs and capture these outputs
# in the neighbouring units sit at the end of a clock tree like this one.
# Counted from the ideal edge, every input bit would get hold buffers for an
# insertion delay that its launching register also has, and a path from an
# input straight to an output would lose that insertion delay from its setup
# budget. Synthesis times an ideal clock, where the two are equal.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set port_reference {}
if {[info exists ::env(COR_PORTS_FROM_TREE)]} {
  set clock_sinks {}
  foreach sink [all_registers -edge_triggered -clock_pins] {
    lappend clock_sinks [get_full_name $sink]
  }
  set port_reference [list -reference_pin [get_pins [lindex [lsort $clock_sinks] 0]]]
}
set_input_delay -max $input_delay_max -clock clk {*}$port_reference $data_inputs
set_input_delay -min $input_delay_min -clock clk {*}$port_reference $data_inputs
set_output_delay -max $output_delay_max -clock clk {*}$port_reference [all_outputs]
set_output_delay -min $output_delay_min -clock clk {*}$port_reference [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]

# Limit the fanout of every net. Without it the resizer left a net of 257
# adder inputs in the normalizer's zero-DM sum unbuffered after placement, at
# a slew of 4 ns.
set_max_fanout 32 [current_design]

# Time the reset port from placement on only. Before placement its net has no
# buffer tree, so its fanout would fail setup by far. The layout steps set
# COR_RESET_TIMED, which drops this exception, so the routed design times the
# reset port under the input delays above.
if {![info exists ::env(COR_RESET_TIMED)]} {
  set_false_path -from [get_ports rst_n]
}
