# Reset release timing

# Read the design
foreach name {FSY_NETLIST FSY_TOP FSY_SDC FSY_SLOW_LIBS FSY_FAST_LIBS} {
  if {![info exists ::env($name)]} {
    error "reset_release.tcl: $name is not set"
  }
}
set fanout_limit 16
set tree_buffer BUFx4_ASAP7_75t_R
set ::env(FSY_TIME_RESET) 1

define_corners WC BC
foreach lib $::env(FSY_SLOW_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(FSY_FAST_LIBS) {
  read_liberty -corner BC $lib
}
read_verilog $::env(FSY_NETLIST)
link_design $::env(FSY_TOP)
read_sdc $::env(FSY_SDC)

# Sort the reset pins by net
# Synthesis leaves every asynchronous reset net to layout, so the net that
# releases a whole build has one driver and a load on every flip-flop. Pins on
# a net driven by a tie cell never change and are only counted, and so are the
# synchronizer's own pins, which the constraints cut from the reset port and
# list in synchronizer_pins.
set reset_pins [all_registers -async_pins]
set cut {}
if {[info exists synchronizer_pins]} {
  foreach pin $synchronizer_pins {
    dict set cut [get_full_name $pin] 1
  }
}
set is_reset_pin {}
foreach pin $reset_pins {
  if {![dict exists $cut [get_full_name $pin]]} {
    dict set is_reset_pin [get_full_name $pin] 1
  }
}
set net_names {}
if {[llength $reset_pins] > 0} {
  foreach net [get_nets -of_objects $reset_pins] {
    dict set net_names [get_full_name $net] 1
  }
}
set reset_nets {}
set tied 0
foreach net_name [dict keys $net_names] {
  set loads {}
  set driver {}
  foreach pin [get_pins -of_objects [get_nets $net_name]] {
    if {[get_property $pin direction] eq "input"} {
      lappend loads [get_full_name $pin]
    } else {
      set driver $pin
    }
  }
  set net_resets [llength [lmap pin $loads {expr {[dict exists $is_reset_pin $pin] ? $pin : [continue]}}]]
  if {$driver ne "" && [llength [get_pins -quiet -of_objects [get_cells -of_objects $driver] \
      -filter "direction==input"]] == 0} {
    incr tied $net_resets
    continue
  }
  set driver_name [expr {$driver eq "" ? "port $net_name" : [get_full_name $driver]}]
  dict set reset_nets $net_name [list $driver_name [lsort $loads]]
}
puts "reset: [llength $reset_pins] asynchronous set and reset pins, $tied of them tied off\
  and [dict size $cut] cut at the synchronizer"

# Buffer the reset nets
# Each net gets a tree of buffers with at most 16 loads a buffer, the loads
# taken in name order, so that the checks see the delay and slew of a built
# tree. Wires are not modelled.
set buffers 0
set released {}
dict for {net_name entry} $reset_nets {
  lassign $entry driver_name loads
  set net_released [lmap pin $loads {expr {[dict exists $is_reset_pin $pin] ? $pin : [continue]}}]
  lappend released {*}$net_released
  puts "reset: net $net_name from $driver_name, [llength $net_released] reset pins of [llength $loads] loads"
  set level 0
  while {[llength $loads] > $fanout_limit} {
    set inputs {}
    for {set first 0} {$first < [llength $loads]} {incr first $fanout_limit} {
      set name reset_tree_$buffers
      make_instance $name $tree_buffer
      make_net $name
      foreach pin [lrange $loads $first [expr {$first + $fanout_limit - 1}]] {
        disconnect_pin $net_name $pin
        connect_pin $name $pin
      }
      connect_pin $name $name/Y
      lappend inputs $name/A
      incr buffers
    }
    set loads $inputs
    incr level
  }
  if {$level > 0} {
    foreach pin $loads {
      connect_pin $net_name $pin
    }
  }
  puts "reset: net $net_name, $level levels of buffers"
}
puts "reset: $buffers buffers added"

# Report the worst paths
puts "=== section recovery"
if {[llength $released] > 0} {
  report_checks -path_delay max -to $released -digits 1 -fields {fanout cap slew}
}
puts "=== section removal"
if {[llength $released] > 0} {
  report_checks -path_delay min -to $released -digits 1 -fields {fanout cap slew}
}

# Check every released pin
puts "=== section pins"
set untimed_recovery 0
set untimed_removal 0
set worst_recovery INF
set worst_removal INF
foreach name $released {
  set pin [get_pins $name]
  set recovery [get_property $pin slack_max]
  set removal [get_property $pin slack_min]
  if {$recovery eq "INF"} {
    incr untimed_recovery
  } elseif {$worst_recovery eq "INF" || $recovery < $worst_recovery} {
    set worst_recovery $recovery
  }
  if {$removal eq "INF"} {
    incr untimed_removal
  } elseif {$worst_removal eq "INF" || $removal < $worst_removal} {
    set worst_removal $removal
  }
}
puts "released pins [llength $released]"
puts "tied pins $tied"
puts "synchronizer pins [dict size $cut]"
puts "tree buffers $buffers"
puts "untimed recovery $untimed_recovery"
puts "untimed removal $untimed_removal"
puts "worst recovery $worst_recovery"
puts "worst removal $worst_removal"
puts "=== section end"
