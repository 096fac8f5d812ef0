# ============================================================================
# constraint.sdc : 425 MHz clock and port delays
# ============================================================================

set clk_name    clk
set clk_port    i_clk
set reset_port  i_rst_n
set clk_period  2353

set input_max   470
set input_min   120
set output_max  470
set output_min  20

# ============================================================================
# Clock
# ============================================================================

create_clock -name $clk_name -period $clk_period [get_ports $clk_port]

# ============================================================================
# Port delays
# ============================================================================

set inputs [all_inputs -no_clocks]

set_input_delay  -max $input_max  -clock $clk_name $inputs
set_input_delay  -min $input_min  -clock $clk_name $inputs
set_output_delay -max $output_max -clock $clk_name [all_outputs]
set_output_delay -min $output_min -clock $clk_name [all_outputs]

# ============================================================================
# Reset before placement
# ============================================================================

# The reset fans out unbuffered to every flop until placement repairs the net,
# so its paths are cut while the core has no rows and only data pins are timed.
# The cut is written into the floorplan SDC, and the layout run must lift it
# with unset_path_exceptions once the net is buffered.
proc sal_core_has_rows {} {
  if {[info commands ord::get_db_block] eq ""} {
    return 0
  }
  set block [ord::get_db_block]
  return [expr {$block ne "NULL" && [llength [$block getRows]] > 0}]
}

if {![sal_core_has_rows]} {
  set_false_path -from [get_ports $reset_port]
}
