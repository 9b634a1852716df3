# Wiring check before the final report

# Count the opens, dead ends, rings and joints of the routed wires. The unit
# report finds only nets without any wire, and a net whose wire misses one
# of its pins still has one.
set wiring_faults [check_wiring -verbose]
set channel [open $::env(REPORTS_DIR)/6_wiring.rpt w]
puts $channel "wiring $wiring_faults"
close $channel
