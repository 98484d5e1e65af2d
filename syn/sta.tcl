foreach lib $::env(HK_LIBS) {
  read_liberty $lib
}
read_db $::env(HK_ODB)
read_sdc $::env(HK_SDC)

# The reset tree is buffered only at placement, so recovery and removal wait
# for the layout and we time the data pins here.
set sta_recovery_removal_checks_enabled 0

set report [open $::env(HK_REPORT) w]
set path_limit 20
set unbuffered_limit 5

proc ps {seconds} {
  return [format "%.1f" [expr {$seconds * 1e12}]]
}

# first hierarchy level below the top of a pin, or the top itself
proc unit_of {pin} {
  if {[sta::Pin_is_top_level_port $pin]} {
    return $::env(HK_TOP)
  }
  set name [get_full_name [sta::Pin_instance $pin]]
  set cut [string first "/" $name]
  if {$cut < 0} {
    return $::env(HK_TOP)
  }
  return [string range $name 0 [expr {$cut - 1}]]
}

# cells between the start point and the end point
proc logic_depth {pins} {
  set cells {}
  foreach pin $pins {
    if {![sta::Pin_is_top_level_port $pin]} {
      dict set cells [get_full_name [sta::Pin_instance $pin]] {}
    }
  }
  foreach pin [list [lindex $pins 0] [lindex $pins end]] {
    if {![sta::Pin_is_top_level_port $pin]} {
      dict unset cells [get_full_name [sta::Pin_instance $pin]]
    }
  }
  return [dict size $cells]
}

# SETUP BEFORE FANOUT BUFFERING
# Nets that leave a kept module are not buffered by synthesis, and a select
# that fans out to hundreds of pins shows nanoseconds of delay. We time the
# netlist as synthesis left it first, then buffer by fanout as the layout
# flow does, before placement and without resizing, and time it again.
set unbuffered_ends [find_timing_paths -path_delay max -group_path_count $unbuffered_limit \
  -endpoint_path_count 1 -sort_by_slack]
if {[llength $unbuffered_ends] == 0} {
  error "no setup path found before fanout buffering"
}
# read the paths before any further timing query, which frees them
set unbuffered_worst [ps [[lindex $unbuffered_ends 0] slack]]
set unbuffered_lines {}
foreach path_end $unbuffered_ends {
  set path [$path_end path]
  lappend unbuffered_lines [format "path %s depth %d from %s to %s" [ps [$path_end slack]] \
    [logic_depth [$path pins]] [get_full_name [[$path start_path] pin]] \
    [get_full_name [$path_end pin]]]
}
puts $report "SECTION unbuffered"
puts $report "worst_slack $unbuffered_worst"
puts $report "failing_endpoints [sta::endpoint_violation_count max]"
foreach line $unbuffered_lines {
  puts $report $line
}
report_checks -path_delay max -group_path_count 1 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 > $::env(HK_REPORT).unbuffered

repair_design -pre_placement

# SETUP, ONE PATH PER ENDPOINT
set ends [find_timing_paths -path_delay max -group_path_count 10000000 \
  -endpoint_path_count 1 -sort_by_slack]
set units {}
set worst_lines {}
set timed 0
set failing 0
set tns 0.0
set internal_worst none
set port_worst none
foreach path_end $ends {
  set role [$path_end check_role]
  if {$role ne "setup" && $role ne "output setup"} {
    continue
  }
  incr timed
  set slack [$path_end slack]
  set path [$path_end path]
  set start [[$path start_path] pin]
  set end [$path_end pin]
  set unit [unit_of $end]
  if {$slack < 0} {
    incr failing
    set tns [expr {$tns + $slack}]
  }
  # ends come sorted by slack, so the first end of a unit is its worst
  if {![dict exists $units $unit]} {
    dict set units $unit [list $slack 0 0 [logic_depth [$path pins]] \
      [get_full_name $start] [get_full_name $end]]
  }
  lassign [dict get $units $unit] unit_worst unit_ends unit_failing depth from to
  dict set units $unit [list $unit_worst [incr unit_ends] \
    [expr {$unit_failing + ($slack < 0)}] $depth $from $to]
  if {[sta::Pin_is_top_level_port $start] || [sta::Pin_is_top_level_port $end]} {
    set kind port
    if {$port_worst eq "none"} {
      set port_worst [ps $slack]
    }
  } else {
    set kind internal
    if {$internal_worst eq "none"} {
      set internal_worst [ps $slack]
    }
  }
  if {[llength $worst_lines] < $path_limit} {
    lappend worst_lines [format "path %s depth %d %s from %s to %s" [ps $slack] \
      [logic_depth [$path pins]] $kind [get_full_name $start] [get_full_name $end]]
  }
}
if {$timed == 0} {
  error "no setup path found"
}

puts $report "SECTION setup"
set worst 1.0
dict for {unit figures} $units {
  set worst [expr {min($worst, [lindex $figures 0])}]
}
puts $report "worst_slack [ps $worst]"
puts $report "internal_worst_slack $internal_worst"
puts $report "port_worst_slack $port_worst"
puts $report "tns [ps $tns]"
puts $report "failing_endpoints $failing"
puts $report "endpoints $timed"

puts $report "SECTION units"
dict for {unit figures} $units {
  lassign $figures unit_worst unit_ends unit_failing depth from to
  puts $report [format "unit %s worst_slack %s endpoints %d failing %d depth %d from %s to %s" \
    $unit [ps $unit_worst] $unit_ends $unit_failing $depth $from $to]
}

puts $report "SECTION worst_paths"
foreach line $worst_lines {
  puts $report $line
}

# HOLD WITH IDEAL CLOCKS
puts $report "SECTION hold"
set hold [lindex [find_timing_paths -path_delay min -sort_by_slack] 0]
if {$hold eq ""} {
  error "no hold path found"
}
puts $report "worst_slack [ps [$hold slack]]"
puts $report "failing_endpoints [sta::endpoint_violation_count min]"

puts $report "SECTION unbuffered_details"
set unbuffered_file [open $::env(HK_REPORT).unbuffered r]
puts -nonewline $report [read $unbuffered_file]
close $unbuffered_file
file delete $::env(HK_REPORT).unbuffered

puts $report "SECTION details"
close $report
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 >> $::env(HK_REPORT)
report_checks -path_delay min -fields {fanout} -digits 1 >> $::env(HK_REPORT)
set report [open $::env(HK_REPORT) a]
puts $report "SECTION end"
close $report
