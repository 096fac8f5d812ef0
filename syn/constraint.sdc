# ============================================================================
# constraint.sdc : 425 MHz clock and unit boundary budget
# ============================================================================

set clk_name    clk
set clk_port    i_clk
set reset_port  i_rst_n
set clk_period  2353

# ============================================================================
# Boundary budget
# ============================================================================

# Every connection between two units, or between a unit and the outside of
# the block, splits one period. The driver keeps its share from the clock edge
# to its output port, and the receiver keeps the rest, less the reserve, from
# its input port to a flop. Output max plus input max is then the period plus
# the reserve on every connection.
set wire_reserve    150
set skew_reserve     50
set jitter_reserve   50
set reserve         [expr {$wire_reserve + $skew_reserve + $jitter_reserve}]
set default_share   1050

# Every output holds its old value for output_hold after the edge, and a
# receiver counts on that less the skew between the two clock trees.
set output_hold     60
set input_min       [expr {$output_hold - $skew_reserve}]

# Connections whose driver keeps another share than the default. Each row
# gives the driving unit and port, the driver's share in ps and every port
# that receives it, so both ends of a connection are set from one row.
set budget_table {
}

# ============================================================================
# Clock
# ============================================================================

create_clock -name $clk_name -period $clk_period [get_ports $clk_port]

# ============================================================================
# Port delays
# ============================================================================

set inputs [all_inputs -no_clocks]

set_input_delay  -max [expr {$reserve + $default_share}]    -clock $clk_name $inputs
set_input_delay  -min $input_min                            -clock $clk_name $inputs
set_output_delay -max [expr {$clk_period - $default_share}] -clock $clk_name [all_outputs]
set_output_delay -min [expr {-$output_hold}]                -clock $clk_name [all_outputs]

# A port named in the table must exist, so that a renamed port fails the run
# instead of falling back to the default
proc sal_budget_ports {unit port} {
  set ports [get_ports -quiet $port]
  if {[llength $ports] == 0} {
    set ports [get_ports -quiet "${port}\[*\]"]
  }
  if {[llength $ports] == 0} {
    error "boundary budget: $unit has no port $port"
  }
  return $ports
}

set design $::env(DESIGN_NAME)

foreach {driver_unit driver_port share receivers} $budget_table {
  if {$design eq $driver_unit} {
    set_output_delay -max [expr {$clk_period - $share}] -clock $clk_name \
      [sal_budget_ports $driver_unit $driver_port]
  }
  foreach {receiver_unit receiver_port} $receivers {
    if {$design eq $receiver_unit} {
      set_input_delay -max [expr {$reserve + $share}] -clock $clk_name \
        [sal_budget_ports $receiver_unit $receiver_port]
    }
  }
}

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
