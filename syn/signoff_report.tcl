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

# Rising-edge launch delays of the transmitter lines per corner, latest and
# earliest, in ps, and the slack of their skew check
foreach corner $::env(CORNERS) {
  foreach port {up_tx_o dn_tx_o} {
    set late {}
    set skew_slack {}
    foreach path_end [find_timing_paths -rise_to [get_ports $port] -path_delay max_rise \
                        -corner $corner -group_path_count 4 -endpoint_path_count 4] {
      lappend late [get_property [lindex [get_property $path_end points] end] arrival]
      if {[$path_end is_data_check]} {
        lappend skew_slack [get_property $path_end slack]
      }
    }
    set early {}
    foreach path_end [find_timing_paths -rise_to [get_ports $port] -path_delay min_rise \
                        -corner $corner -group_path_count 4 -endpoint_path_count 4] {
      lappend early [get_property [lindex [get_property $path_end points] end] arrival]
    }
    if {[llength $late] && [llength $early]} {
      puts $channel [format "%-16s %-4s %-8s %.2f %.2f" tx_launch $corner $port \
                       [tcl::mathfunc::max {*}$late] [tcl::mathfunc::min {*}$early]]
    }
    if {[llength $skew_slack]} {
      puts $channel [format "%-16s %-4s %-8s %.2f" tx_skew_slack $corner $port \
                       [tcl::mathfunc::min {*}$skew_slack]]
    }
  }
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
