# ============================================================================
# pnr_reset.tcl : reset timing from clock tree synthesis on
# ============================================================================

# Placement has buffered the reset net by now, so the synthesis exception on
# rst_n goes. The SDC written after this stage no longer holds it, and every
# later stage checks recovery and removal.
# A unit without the port has no exception to take off.
if {[llength [get_ports -quiet rst_n]] > 0} {
  unset_path_exceptions -from [get_ports rst_n]
}
