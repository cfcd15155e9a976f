# =============================================================================
# flops.tcl : gatesyn script listing every flop and its clock gate
# =============================================================================

# Words: FILE_LIST OUT_FILE LIB_DIR THREADS [NAME=VALUE ..]
lassign $argv file_list out_file lib_dir threads
set defines [lrange $argv 4 end]
set record ${out_file}.record

# -----------------------------------------------------------------------------
# Cells
# -----------------------------------------------------------------------------

foreach lib {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
} {
  read_liberty [file join $lib_dir $lib]
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $threads

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------

set base [file dirname $file_list]
set sources {}
set include_dirs {}
set channel [open $file_list r]
foreach line [split [read $channel] "\n"] {
  regsub {//.*$|#.*$} $line {} line
  foreach word $line {
    if {[regexp {^\+incdir\+(.*?)\+?$} $word -> dir]} {
      lappend include_dirs [file join $base $dir]
    } else {
      lappend sources [file join $base $word]
    }
  }
}
close $channel

set rtl_options [list -top vp_top -define VP_ASAP7 -define SYNTHESIS]
foreach dir $include_dirs {
  lappend rtl_options -include $dir
}
foreach define $defines {
  lappend rtl_options -define $define
}
read_rtl {*}$rtl_options $sources
set_design_rules -same_polarity
set_reset_inputs rst_ni

# -----------------------------------------------------------------------------
# Build and flop list
# -----------------------------------------------------------------------------

# The flop set does not depend on the effort, so the low effort is enough
synthesize -effort low
write_register_record $record

# One line per flop that synthesis keeps: its source name, then the instance
# of the clock gate before it or - for a free-running flop
set channel [open $record r]
set out [open $out_file w]
foreach line [split [read $channel] "\n"] {
  if {$line eq "" || [string index $line 0] eq "#"} {
    continue
  }
  set fields [split $line "\t"]
  if {[lindex $fields 1] ne "kept"} {
    continue
  }
  set gate -
  regexp {clock gate (\S+)} [lindex $fields 5] -> gate
  puts $out "[lindex $fields 0]\t$gate"
}
close $channel
close $out
