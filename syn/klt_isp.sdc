# Kloten-ISP constraints

# Times in ps and capacitance in fF, the units of the ASAP7 cell libraries
set clock_period 3000
set input_max 900
set input_min 50
set output_max 900
set output_min -50
set port_load 4.0

# Core clock
create_clock -name clk -period $clock_period [get_ports clk]

# The port delays are budgets from the neighbours' registers, which sit on a
# clock tree like this one, so they refer to a virtual clock of the same
# period that the router aligns with the tree. On clk itself every input
# would lose the tree's latency to hold and every output to setup.
create_clock -name clk_io -period $clock_period

# Sensor, memory and host inputs
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock clk_io $data_inputs
set_input_delay -min $input_min -clock clk_io $data_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# Sensor, memory and host outputs
set_output_delay -max $output_max -clock clk_io [all_outputs]
set_output_delay -min $output_min -clock clk_io [all_outputs]
set_load $port_load [all_outputs]

# rst_n is the asynchronous reset: its assertion reaches the internal reset
# and the ready and fault outputs without a clock, and its release is
# synchronized by two stages, so neither needs a timed path. A unit laid out
# on its own has the synchronized rst instead, which is timed.
set async_reset [get_ports -quiet rst_n]
if {[llength $async_reset] > 0} {
  set_false_path -from $async_reset
}
