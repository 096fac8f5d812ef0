# ============================================================================
# lift_reset_cut.tcl : time the reset once placement has buffered it
# ============================================================================

# The reset paths are cut in the floorplan SDC, while the net is still
# unbuffered. CTS repairs them with the rest, and every later SDC of the
# flow is written without the cut.
unset_path_exceptions -from [get_ports i_rst_n]
puts "reset paths from i_rst_n are timed from CTS on"
