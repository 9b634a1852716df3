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
