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
set clock_ports [get_ports -quiet $clock_port_name]
if {[llength $clock_ports] > 0} {
  create_clock -name clk -period $clock_period $clock_ports
}

# Pick the reference register of the ports
# Every port of a unit is driven or read by registers behind the block's clock
# tree, so in layout the port delays count from the clock's arrival at one
# register of the unit, and carry the tree's latency at each corner once the
# clock is propagated. That register stands for the others within the tree's
# skew. Synthesis reads this file before the registers have their names, and
# there the clock is ideal, so FSY_PORT_REFERENCE is set in layout only.
set reference_pin {}
if {[info exists ::env(FSY_PORT_REFERENCE)] && [llength $clock_ports] > 0} {
  set register_clocks {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    lappend register_clocks [get_full_name $pin]
  }
  if {[llength $register_clocks] > 0} {
    set reference_pin [get_pins [lindex [lsort $register_clocks] 0]]
  }
}

# Choose the port clock
# A unit without a clock port or registers, such as a SECDED coder, and
# synthesis, time the ports against a virtual clock of the same period.
if {[llength $reference_pin] > 0} {
  set port_clock clk
  set port_reference [list -reference_pin $reference_pin]
} else {
  create_clock -name clk_ports -period $clock_period
  set port_clock clk_ports
  set port_reference {}
}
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
  set_input_delay -max $input_delay_max -clock $port_clock {*}$port_reference $data_inputs
  set_input_delay -min $input_delay_min -clock $port_clock {*}$port_reference $data_inputs
  set_driving_cell -lib_cell $driving_cell -pin $driving_pin $data_inputs
}

# Constrain the outputs
if {[llength $data_outputs] > 0} {
  set_output_delay -max $output_delay_max -clock $port_clock {*}$port_reference $data_outputs
  set_output_delay -min $output_delay_min -clock $port_clock {*}$port_reference $data_outputs
  set_load $output_load $data_outputs
}

# Limit the fan-out
# Synthesis builds buffer trees only under a fan-out limit, so without one its
# timing reports show wide nets unbuffered.
set_max_fanout 16 [current_design]

# Time the reset pins
# The reset synchronizer releases every reset flip-flop of the block in one
# cycle, so the recovery and removal checks of every reset pin are timed where
# FSY_TIME_RESET is set: in layout, and in the synthesis reports and the reset
# release timing on the synthesized netlist. The synthesis build itself runs
# without it and cuts every reset pin, which leaves the reset net unbuffered
# for layout.
set reset_pins [all_registers -async_pins]
if {![info exists ::env(FSY_TIME_RESET)] && [llength $reset_pins] > 0} {
  set_false_path -to $reset_pins
}

# Cut the synchronizer's own reset input
# The reset port is released at any time, with no relation to the clock, and
# the two synchronizer stages are there to take it, so the port's paths to
# their reset pins are not timed.
set synchronizer_pins {}
set synchronizer_alone [expr {[llength [get_ports -quiet rst_no]] > 0}]
foreach pin $reset_pins {
  if {$synchronizer_alone || [string match {*u_reset_sync*} [get_full_name $pin]]} {
    lappend synchronizer_pins $pin
  }
}
if {[info exists ::env(FSY_TIME_RESET)] && [llength $synchronizer_pins] > 0} {
  set_false_path -from [get_ports rst_ni] -to $synchronizer_pins
}
