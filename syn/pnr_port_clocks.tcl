# Before the clock tree is built, count each port's delays from the clock at
# the register it faces, so that a unit layout times its ports as if the
# neighbour's register sat on the same tree branch.
#
# The SDC times ports against the ideal clock. Once the tree is built a
# unit's registers see their clock 250 to 450 ps after the clock port, while
# the neighbours' registers, which hang on the same tree in the full design,
# would still be timed at the port's ideal edge. The budgets stay those of
# syn/constraint.sdc.
set period [get_property [get_clocks core_clock] period]
set max_delay [expr {0.4 * $period}]
set min_delay 20
set skip [list clk_i rst_ni]

# clock pin of the register at one end of a path
proc register_clock_pin {pin} {
  foreach candidate [get_pins -of_objects [get_cells [get_full_name [$pin instance]]]] {
    if {[get_property $candidate is_register_clock]} {
      return $candidate
    }
  }
  return ""
}

# REFERENCE PINS
set inputs {}
foreach port [all_inputs] {
  if {[lsearch -exact $skip [get_full_name $port]] >= 0} {
    continue
  }
  set path_end [lindex [find_timing_paths -from $port -path_delay max] 0]
  if {$path_end ne ""} {
    lappend inputs $port [register_clock_pin [$path_end pin]]
  }
}
set outputs {}
foreach port [all_outputs] {
  set path_end [lindex [find_timing_paths -to $port -path_delay max] 0]
  if {$path_end ne ""} {
    lappend outputs $port [register_clock_pin [lindex [[$path_end path] pins] 0]]
  }
}

# DELAYS
set count 0
foreach {port reference} $inputs {
  if {$reference ne ""} {
    set_input_delay -max $max_delay -clock core_clock -reference_pin $reference $port
    set_input_delay -min $min_delay -clock core_clock -reference_pin $reference $port
    incr count
  }
}
foreach {port reference} $outputs {
  if {$reference ne ""} {
    set_output_delay -max $max_delay -clock core_clock -reference_pin $reference $port
    set_output_delay -min [expr {-$min_delay}] -clock core_clock -reference_pin $reference $port
    incr count
  }
}
puts "Port delays counted from a register clock pin: $count ports"
