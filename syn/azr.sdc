# ============================================================================
# azr.sdc : clock and port constraints of every unit
# ============================================================================

# Times in picoseconds, the unit of the ASAP7 libraries

# ============================================================================
# Clock
# ============================================================================

set clk_period 2778
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# ============================================================================
# Port budgets
# ============================================================================

set data_inputs [list]
foreach port [all_inputs] {
  set name [get_name $port]
  if {$name ne "clk" && $name ne "rst_n"} {
    lappend data_inputs $port
  }
}

set_input_delay  -clock clk -max 700 $data_inputs
set_input_delay  -clock clk -min 50  $data_inputs
set_output_delay -clock clk -max 700 [all_outputs]
set_output_delay -clock clk -min 50  [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# ============================================================================
# Reset
# ============================================================================

# The reset net has no buffers before placement, and one unbuffered net to
# every register would set the worst slack. Recovery and removal from rst_n
# are left out of synthesis and placement for that reason. Layout takes the
# exception off again before clock tree synthesis (syn/pnr_reset.tcl), once
# the reset tree is built, and times the reset from there on.
set_input_delay -clock clk -max 700 [get_ports rst_n]
set_input_delay -clock clk -min 50  [get_ports rst_n]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports rst_n]
set_false_path -from [get_ports rst_n]
