# Synthesis script for gatesyn
#
# Run as: gatesyn tools/synth.tcl NAME=VALUE ...
# Words: top, sources (an expanded file list with the macro models), macros,
# libs (standard cells first, macros last), dont_use, sdc, out (the result
# folder), threads, and params (NAME=VALUE parameters of the top, may be empty).

foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> name value]} {
    error "synth.tcl: word '$word' is not NAME=VALUE"
  }
  set option($name) $value
}
foreach name {top sources macros libs dont_use sdc out threads} {
  if {![info exists option($name)]} {
    error "synth.tcl: $name= is missing"
  }
}
set out $option(out)
file mkdir $out
puts "synth: top $option(top), results in $out"

# Read the libraries
set_thread_count $option(threads)
read_liberty -dont_use $option(dont_use) {*}$option(libs)

# Read the sources from the expanded list
set includes {}
set defines {}
set files {}
set list_file [open $option(sources) r]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq ""} {
    continue
  } elseif {[string match "+incdir+*" $line]} {
    foreach folder [split [string range $line 8 end] "+"] {
      if {$folder ne ""} {
        lappend includes -include $folder
      }
    }
  } elseif {[string match "+define+*" $line]} {
    foreach define [split [string range $line 8 end] "+"] {
      if {$define ne ""} {
        lappend defines -define $define
      }
    }
  } else {
    lappend files $line
  }
}
close $list_file

set boxes {}
foreach macro $option(macros) {
  lappend boxes -blackbox $macro
}
set parameters {}
if {[info exists option(params)]} {
  foreach parameter $option(params) {
    lappend parameters -parameter $parameter
  }
}
read_rtl -top $option(top) {*}$includes {*}$defines {*}$parameters {*}$boxes {*}$files

# Keep each register in its own polarity, so the netlist can be proved
set_design_rules -same_polarity

# Keep the modules for area by unit, optimising across their borders
set_keep_hierarchy -all -across

# Buffer data pins of registers and macros where four or more share a signal,
# so that the reports time those nets as built. Aim at 88% of the period,
# because the layout estimate counts on repair that the netlist does not hold
# yet, and a netlist built to the full period misses it in report_checks.
set_layout_estimate -figures {pin_trees 4 aim 0.88}

# Constrain and build
read_sdc $option(sdc)
puts "synth: building"
synthesize -stages $out/stages

# Write the netlist, and a flat copy for the reset release timing
write_netlist $out/netlist.v
write_netlist -flat $out/netlist_flat.v

# Time the reset pins for the reports
# The build keeps the reset pins cut, since timing them there changes the
# netlists and costs setup slack elsewhere. The constraints are
# read again with FSY_TIME_RESET set, so the reports time recovery on the
# netlist as built, with the reset net counted as buffered. Removal is a hold
# check, which gatesyn does not time.
set reset_pins [all_registers -async_pins]
if {[llength $reset_pins] > 0} {
  unset_path_exceptions -to $reset_pins
}
set ::env(FSY_TIME_RESET) 1
read_sdc $option(sdc)

# Report the reset release
proc report_reset {} {
  set pins [all_registers -async_pins]
  puts "reset pins [llength $pins]"
  if {[llength $pins] > 0} {
    report_checks -to $pins -path_count 3 -digits 1
  }
}

# Report the results
# Each report goes to standard output under a marker line that the report
# parser splits on.
foreach {name command} {
  results   {report_results}
  wns       {report_wns -digits 1}
  tns       {report_tns -digits 1}
  paths     {report_checks -path_count 10 -digits 1}
  ends      {report_checks -path_count 200 -format end -digits 1}
  estimate  {report_estimate -path_count 4}
  memories  {report_memories}
  self      {report_self_check}
  reset     {report_reset}
} {
  puts "=== section $name"
  eval $command
}
puts "=== section end"

puts "synth: done"
