# ============================================================================
# syn_unit.tcl : gatesyn synthesis of one unit for layout
# ============================================================================

# Arguments: top module, file list, output folder, thread count, then Liberty
# files with the macros last, since the first library sets the time unit.
set top_module [lindex $argv 0]
set file_list  [lindex $argv 1]
set out_dir    [lindex $argv 2]
set threads    [lindex $argv 3]
set libraries  [lrange $argv 4 end]
set sdc_file   $::env(SYNTH_SDC)

set dont_use {}
if {[info exists ::env(DONT_USE_CELLS)]} {
  set dont_use $::env(DONT_USE_CELLS)
}

# ============================================================================
# Libraries and sources
# ============================================================================

foreach library $libraries {
  if {[llength $dont_use] > 0} {
    read_liberty -dont_use $dont_use $library
  } else {
    read_liberty $library
  }
}

set_thread_count $threads
set_memory_limit 4096
set_design_rules -same_polarity

source [file join [file dirname [info script]] syn_read.tcl]
azr_read_rtl $top_module $file_list
read_sdc $sdc_file

# ============================================================================
# Synthesis
# ============================================================================

# Inner stages are kept for the proof of the routed netlist
synthesize -profile -stages $out_dir/stages

write_netlist -flat $out_dir/$top_module.v

# ============================================================================
# Reports
# ============================================================================

report_results                > $out_dir/results.rpt

# Notes of the results report become comments, so that the layout check
# finds a key and a number on every other line
set handle [open $out_dir/results.rpt r]
set lines  [split [string trimright [read $handle] "\n"] "\n"]
close $handle
set handle [open $out_dir/results.rpt w]
foreach line $lines {
  if {$line ne "" && ![string match "#*" $line]
      && ![regexp {^[a-z ]+ -?[0-9.]+( s| MB)?$} $line]} {
    set line "# $line"
  }
  puts $handle $line
}
close $handle
report_cell_usage -flat       > $out_dir/cells.rpt
report_memories               > $out_dir/memories.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_worst_slack -max       > $out_dir/worst_slack.rpt
report_tns -max               > $out_dir/tns.rpt
report_checks -path_count 10  > $out_dir/paths.rpt
