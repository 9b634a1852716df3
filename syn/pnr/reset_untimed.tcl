# Reset left untimed before placement

# Drop the paths from the unit reset until placement has buffered its net,
# because the floorplan repair would otherwise work on one unbuffered net
# that reaches every control register
set reset_ports [get_ports -quiet rst]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
