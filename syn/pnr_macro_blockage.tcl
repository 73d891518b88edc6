# Routing blockages over the register file macros

# Block M4 over each 1R1W register file macro, except for the column of its
# signal pins. The abstracts of these macros leave M4 open between the pin
# column and their power rails, so the router runs pin wires into that gap and
# ends them closer to the rails than the spacing rules allow. The RAM macros
# have M4 blocked over their whole body and route clean.
set block [ord::get_db_block]
set m4 [[ord::get_db_tech] findLayer M4]
set blocked 0
foreach inst [$block getInsts] {
  if {![string match fakeregfile* [[$inst getMaster] getName]]} {
    continue
  }
  set box [$inst getBBox]
  set x_min [$box xMin]
  set x_max [$box xMax]

  # Find the pin column
  set pin_low $x_max
  set pin_high $x_min
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
      continue
    }
    set pin_box [$iterm getBBox]
    set pin_low [expr {min($pin_low, [$pin_box xMin])}]
    set pin_high [expr {max($pin_high, [$pin_box xMax])}]
  }

  # Block the rest of the macro
  if {$pin_high - $x_min < $x_max - $pin_low} {
    odb::dbObstruction_create $block $m4 $pin_high [$box yMin] $x_max [$box yMax]
  } else {
    odb::dbObstruction_create $block $m4 $x_min [$box yMin] $pin_low [$box yMax]
  }
  incr blocked
}
puts "macro blockage: blocked M4 over $blocked register file macros"
