# Corner figures for the unit summary

set report_file $::env(REPORTS_DIR)/6_unit.rpt

# Count the logic cells and macros, leaving out taps, fillers and decaps
set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  if {![regexp {^(TAPCELL|FILLER|DECAP)} [[$inst getMaster] getName]]} {
    incr cells
  }
}
set channel [open $report_file w]
puts $channel "cells $cells"

# Record the period of every clock, against which the slacks are measured
foreach clock [all_clocks] {
  puts $channel "clock [get_property $clock name] [get_property $clock period]"
}
close $channel

# Report the worst setup and hold path at each corner
foreach corner {WC BC} {
  foreach delay {max min} {
    set channel [open $report_file a]
    puts $channel "section $delay $corner"
    close $channel
    report_checks -path_delay $delay -corner $corner -format end \
      -group_path_count 1 -digits 1 >> $report_file
  }
}

# Count the nets left without a wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set channel [open $report_file a]
puts $channel "unrouted $unrouted"
close $channel

# List every pair of input and output port joined without a register, with
# the worst setup slack at WC and hold slack at BC of its paths. Each input
# is searched on its own, so that one output reached from many inputs cannot
# hide the others behind its path count.
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set output_count [llength $outputs]
set pairs [dict create]
foreach input $inputs {
  foreach {delay corner} {max WC min BC} {
    set ends [find_timing_paths -from $input -to $outputs -unconstrained \
      -path_delay $delay -corner $corner -group_path_count $output_count \
      -endpoint_path_count 1]
    foreach end $ends {
      set key [list [get_full_name [get_property $end startpoint]] \
        [get_full_name [get_property $end endpoint]]]
      dict set pairs $key $delay [get_property $end slack]
    }
  }
}
set channel [open $report_file a]
puts $channel "through [dict size $pairs]"
dict for {key slacks} $pairs {
  lassign $key start end
  set setup [expr {[dict exists $slacks max] ? [dict get $slacks max] : "none"}]
  set hold [expr {[dict exists $slacks min] ? [dict get $slacks min] : "none"}]
  puts $channel "path $start $end $setup $hold"
}
close $channel

# List the ports that lack a minimum or maximum delay and the endpoints
# without a check, on the final constraints. The flow's own check_setup runs
# at the floorplan, while rst is untimed, and gives counts alone.
set channel [open $report_file a]
puts $channel "constraints"
close $channel
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints >> $report_file
