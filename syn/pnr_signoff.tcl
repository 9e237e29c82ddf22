# Sign-off figures

proc signoff_line {channel name value} {
  puts $channel [format "%-20s %s" $name $value]
}

set signoff_file [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set signoff [open $signoff_file w]
set block [ord::get_db_block]

# Count cells and area, leaving out fill and tap cells
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
  } elseif { [$master isCore] && ![$master isFiller] && [$master getType] ne "CORE_WELLTAP" } {
    incr cells
  }
}
signoff_line $signoff cells $cells
signoff_line $signoff macros $macros
signoff_line $signoff area_um2 [format %.2f [expr { 1e12 * [rsz::design_area] }]]
signoff_line $signoff utilization_pct [format %.2f [expr { 100.0 * [rsz::utilization] }]]

# Count signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
signoff_line $signoff unrouted_nets $unrouted
close $signoff

# Write the worst setup and hold path of each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    report_checks -path_delay $delay -corner $corner -group_path_count 1 -digits 1 \
      -format full > [file join $::env(REPORTS_DIR) 6_signoff_${check}_${corner}.rpt]
  }
}

# Write the worst paths from the inputs and to the outputs
# Behind the clock tree the port side of each path must carry the clock's
# propagated arrival, which the layout report checks in these files.
set port_ends [dict create in [list -from [all_inputs -no_clocks]] out [list -to [all_outputs]]]
foreach corner $::env(CORNERS) {
  dict for {side ends} $port_ends {
    set report [file join $::env(REPORTS_DIR) 6_signoff_ports_${side}_${corner}.rpt]
    if { [llength [lindex $ends 1]] == 0 } {
      close [open $report w]
      continue
    }
    report_checks -path_delay min_max -corner $corner {*}$ends -group_path_count 1 -digits 1 \
      -format full > $report
  }
}

# Write the worst hold path into each unit that misses hold on its own
# Laid out alone, the noise filter and the wire mask miss hold from input
# ports straight into registers. In the whole build registers drive those
# inputs, so the whole layout writes their own worst paths as well.
foreach unit {u_noise_filter u_wire_mask} {
  set endpoints [get_pins -quiet $unit/*/D]
  if { [llength $endpoints] == 0 } {
    continue
  }
  foreach corner $::env(CORNERS) {
    report_checks -path_delay min -corner $corner -to $endpoints -group_path_count 1 -digits 1 \
      -format full > [file join $::env(REPORTS_DIR) 6_signoff_hold_${corner}_${unit}.rpt]
  }
}
