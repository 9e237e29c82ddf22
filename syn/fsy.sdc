# Forsythia-TF timing constraints

# Times are in ps and loads in fF, the units of the ASAP7 cell libraries.
set clock_period 2083
set clock_port_name clk_i

# Port budgets
set input_delay_max 400
set input_delay_min 40
set output_delay_max 400
set output_delay_min 0
set setup_uncertainty 100
set hold_uncertainty 20
set driving_cell BUFx2_ASAP7_75t_R
set driving_pin Y
set output_load 4

# Create the clock
# A unit without a clock port, such as a SECDED coder, has its ports timed
# against the port clock alone.
set clock_ports [get_ports -quiet $clock_port_name]
if {[llength $clock_ports] > 0} {
  create_clock -name clk -period $clock_period $clock_ports
}

# Create the port clock
# Every port of a unit is driven or read by registers behind the block's clock
# tree, so its delays are given against a virtual clock of the same period,
# which layout aligns with the tree's arrival at the unit's registers.
create_clock -name clk_ports -period $clock_period
set_clock_uncertainty -setup $setup_uncertainty [all_clocks]
set_clock_uncertainty -hold $hold_uncertainty [all_clocks]

# Collect the data ports
set data_inputs {}
foreach port [all_inputs] {
  if {[get_name $port] ne $clock_port_name} {
    lappend data_inputs $port
  }
}
set data_outputs [all_outputs]

# Constrain the inputs
if {[llength $data_inputs] > 0} {
  set_input_delay -max $input_delay_max -clock clk_ports $data_inputs
  set_input_delay -min $input_delay_min -clock clk_ports $data_inputs
  set_driving_cell -lib_cell $driving_cell -pin $driving_pin $data_inputs
}

# Constrain the outputs
if {[llength $data_outputs] > 0} {
  set_output_delay -max $output_delay_max -clock clk_ports $data_outputs
  set_output_delay -min $output_delay_min -clock clk_ports $data_outputs
  set_load $output_load $data_outputs
}

# Limit the fan-out
# Synthesis builds buffer trees only under a fan-out limit, so without one its
# timing reports show wide nets unbuffered.
set_max_fanout 16 [current_design]

# Leave the reset pins untimed before placement
# The reset net is not buffered until placement, so its recovery and removal
# checks mean nothing before then. Set FSY_TIME_RESET in the environment from
# placement on to time them.
set reset_pins [all_registers -async_pins]
if {![info exists ::env(FSY_TIME_RESET)] && [llength $reset_pins] > 0} {
  set_false_path -to $reset_pins
}
