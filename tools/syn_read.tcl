# ============================================================================
# syn_read.tcl : RTL read of a file list for gatesyn
# ============================================================================

# File list: one source or +define+ a line, paths from the repository root.
# AZR_SYNTH_MACROS is always defined, so arrays go onto the macros.
proc azr_read_rtl {top_module file_list} {
  set sources {}
  set defines {AZR_SYNTH_MACROS}
  set list_handle [open $file_list r]
  foreach line [split [read $list_handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[string match "+define+*" $line]} {
      foreach name [lrange [split $line "+"] 2 end] {
        if {$name ne ""} {
          lappend defines $name
        }
      }
    } else {
      lappend sources $line
    }
  }
  close $list_handle

  set rtl_options {}
  foreach name $defines {
    lappend rtl_options -define $name
  }
  read_rtl -top $top_module {*}$rtl_options {*}$sources
}
