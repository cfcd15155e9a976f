# =============================================================================
# synth.tcl : gatesyn script for one module at the slow corner
# =============================================================================

# Words: TOP FILE_LIST SDC OUT_DIR LIB_DIR THREADS [ideal_clock] [stages]
#        [NAME=VALUE ..]
lassign $argv top file_list sdc_file out_dir lib_dir threads
set ideal_clock 0
set stages 0
set defines {}
foreach word [lrange $argv 6 end] {
  switch -- $word {
    ideal_clock {set ideal_clock 1}
    stages      {set stages 1}
    default     {lappend defines $word}
  }
}
file mkdir $out_dir

proc out {name} {
  return [file join $::out_dir $name]
}

# -----------------------------------------------------------------------------
# Cells
# -----------------------------------------------------------------------------

# The first library sets the units (ps, fF)
foreach lib {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
} {
  read_liberty [file join $lib_dir $lib]
}

# The wrapper instantiates its ICG cell by name, so the dont_use warning on it
# (OUT-012) is expected. The pattern keeps synthesis from adding gates of its own.
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $threads

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------

# File list, paths relative to the list
proc read_file_list {list_path} {
  set base [file dirname $list_path]
  set files {}
  set include_dirs {}
  set channel [open $list_path r]
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$|#.*$} $line {} line
    foreach word $line {
      if {[regexp {^\+incdir\+(.*?)\+?$} $word -> dir]} {
        lappend include_dirs [file join $base $dir]
      } else {
        lappend files [file join $base $word]
      }
    }
  }
  close $channel
  return [list $files $include_dirs]
}

lassign [read_file_list $file_list] sources include_dirs

set rtl_options [list -top $top -define VP_ASAP7 -define SYNTHESIS]
foreach dir $include_dirs {
  lappend rtl_options -include $dir
}
foreach define $defines {
  lappend rtl_options -define $define
}
read_rtl {*}$rtl_options $sources

# Registers keep their polarity, for the equivalence check
set_design_rules -same_polarity
set_reset_inputs rst_ni

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------

read_sdc $sdc_file

# A unit's ports face neighbours whose flops sit behind clock gates of the
# same depth, so the clock tree must not lend time to port paths. A zero
# network latency turns off the tree of the layout estimate.
if {$ideal_clock} {
  set_clock_latency 0 [get_clocks clk]
}

# Inner stages guide the equivalence check and leave the netlist unchanged
set synth_options [list -removed [out removed.txt]]
if {$stages} {
  file delete -force [out stages]
  lappend synth_options -stages [out stages]
}
synthesize {*}$synth_options

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

write_netlist [out $top.v]
report_results > [out results.txt]
report_estimate -path_count 4 > [out estimate.txt]
report_checks -path_count 5 > [out paths.txt]
report_checks -path_count 50 -format end > [out endpoints.txt]
report_cell_usage -flat > [out cells.txt]

# Lowest slack in a report, or none
proc lowest_slack {file_name} {
  set channel [open $file_name r]
  set text [read $channel]
  close $channel
  set lowest none
  foreach {match value} [regexp -all -inline {slack (-?[0-9.]+)} $text] {
    if {$lowest eq "none" || $value < $lowest} {
      set lowest $value
    }
  }
  return $lowest
}

# Worst slack by path group
set reg_clock [all_registers -clock_pins]
set reg_data [all_registers -data_pins]
set groups [dict create \
  reg_to_reg [list $reg_clock $reg_data] \
  in_to_reg  [list [all_inputs] $reg_data] \
  reg_to_out [list $reg_clock [all_outputs]] \
  in_to_out  [list [all_inputs] [all_outputs]]]
set group_slack [dict create]
dict for {group ends} $groups {
  lassign $ends from to
  set file_name [out group_$group.txt]
  report_checks -from $from -to $to -path_count 1 > $file_name
  dict set group_slack $group [lowest_slack $file_name]
}

# Flops behind a clock gate, by the driver of their clock net
set gated 0
set free 0
foreach clock_pin $reg_clock {
  set behind_gate 0
  foreach pin [get_pins -quiet -of_objects [get_nets -of_objects $clock_pin]] {
    if {[get_property $pin direction] ne "output"} {
      continue
    }
    set cell [get_cells -of_objects $pin]
    if {[string match ICG* [get_property $cell ref_name]]} {
      set behind_gate 1
    }
  }
  if {$behind_gate} {
    incr gated
  } else {
    incr free
  }
}

# Cells, registers and area as report_results gives them
set channel [open [out results.txt] r]
set results [read $channel]
close $channel
regexp {cells (\d+)} $results -> cell_count
regexp {area ([0-9.]+)} $results -> area

set summary [open [out summary.txt] w]
puts $summary [format "%-22s %s" top $top]
puts $summary [format "%-22s %s" defines [join $defines " "]]
puts $summary [format "%-22s %s" clock [expr {$ideal_clock ? "ideal" : "estimated tree"}]]
puts $summary [format "%-22s %s" estimate_slack_ps [lowest_slack [out estimate.txt]]]
puts $summary [format "%-22s %.1f" worst_slack_ps [worst_slack -max]]
puts $summary [format "%-22s %.1f" total_negative_ps [total_negative_slack -max]]
dict for {group slack} $group_slack {
  puts $summary [format "%-22s %s" ${group}_slack_ps $slack]
}
puts $summary [format "%-22s %s" cells $cell_count]
puts $summary [format "%-22s %s" area_um2 $area]
puts $summary [format "%-22s %d" flops [expr {$gated + $free}]]
puts $summary [format "%-22s %d" flops_gated $gated]
puts $summary [format "%-22s %d" flops_free $free]
close $summary
