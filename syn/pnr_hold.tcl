# Input delays from the clock tree and hold repair of port paths

# Count the minimum input delay from the earliest register clock of the unit
# and the maximum from the latest, now that the clock is propagated. The
# constraints file counts both from one register chosen by name, because
# before the clock tree is built all registers see the same clock. This takes
# the pessimistic end of the clock skew for each check.
set earliest {}
set latest {}
foreach sink [all_registers -edge_triggered -clock_pins] {
  set arrival_min [get_property $sink arrival_min_rise]
  set arrival_max [get_property $sink arrival_max_rise]
  if {$earliest eq {} || $arrival_min < $earliest_arrival} {
    set earliest $sink
    set earliest_arrival $arrival_min
  }
  if {$latest eq {} || $arrival_max > $latest_arrival} {
    set latest $sink
    set latest_arrival $arrival_max
  }
}
set constraints [open [file join [file dirname [info script]] cor_top.sdc]]
set text [read $constraints]
close $constraints
regexp {set input_delay_min (\S+)} $text -> input_delay_min
regexp {set input_delay_max (\S+)} $text -> input_delay_max
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -min $input_delay_min -clock clk -reference_pin $earliest $data_inputs
set_input_delay -max $input_delay_max -clock clk -reference_pin $latest $data_inputs
puts "input delays: minimum from [get_full_name $earliest] ($earliest_arrival ps),\
  maximum from [get_full_name $latest] ($latest_arrival ps)"

# Repair hold again with a larger buffer budget, then legalize. Registers
# clocked later than the earliest one still need hold buffers on their input
# paths, more than the default budget of the repair allows in a large unit.
repair_timing -hold -max_buffer_percent 80 -hold_margin $::env(HOLD_SLACK_MARGIN) -verbose
detailed_placement
check_placement
