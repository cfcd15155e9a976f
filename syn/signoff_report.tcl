# =============================================================================
# signoff_report.tcl : sign-off figures of the routed block
# =============================================================================

set report_file [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set channel [open $report_file w]

# Worst slack per corner, in ps
foreach corner $::env(CORNERS) {
  puts $channel [format "%-16s %-4s %.2f" setup_slack $corner [worst_slack -max -corner $corner]]
  puts $channel [format "%-16s %-4s %.2f" hold_slack $corner [worst_slack -min -corner $corner]]
}

# Signal nets with two or more pins and no wire
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $channel [format "%-16s %d" unrouted_nets $unrouted]

# Cells and their area, fillers and taps apart
set dbu [$block getDbUnitsPerMicron]
set cells 0
set area 0.0
set physical 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    incr physical
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
puts $channel [format "%-16s %d" cells $cells]
puts $channel [format "%-16s %d" physical_cells $physical]
puts $channel [format "%-16s %.1f" cell_area_um2 $area]
puts $channel [format "%-16s %.1f" core_area_um2 $core_area]
close $channel
