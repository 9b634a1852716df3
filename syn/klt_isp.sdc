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

# Sensor, memory and host inputs
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# Sensor, memory and host outputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
set_load $port_load [all_outputs]

# rst_n is asynchronous at the pin and only reaches the reset synchronizer,
# whose two stages settle it, so no timing path starts there
set_false_path -from [get_ports rst_n]
