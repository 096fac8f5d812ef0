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
# to its output port, and the receiver keeps the rest, less the reserve for
# wire and skew, from its input port to a flop.
set wire_reserve    150
set skew_reserve     50
set reserve         [expr {$wire_reserve + $skew_reserve}]
set default_share   1050

# Clock uncertainty applies to every path of a unit, port paths included.
# Each end of a crossing sees it in its own check, so the driver's output max
# delay gives it back and a composed path pays it once. A hold path launches
# and captures on one edge, where period jitter cancels.
set setup_uncertainty 50
set hold_uncertainty  20

# Every output holds its old value for output_hold after the edge, and a
# receiver counts on that less the skew between the two clock trees. The
# receiver's input min delay gives back the hold uncertainty that the driver
# already holds.
set output_hold     60
set input_min       [expr {$output_hold - $skew_reserve + $hold_uncertainty}]

# Connections between units take their split from syn/budget_table.tcl.
# Each row gives the driving unit and port, the driver's share in ps and
# every port that receives it, so both ends of a connection are set from one
# row. The shares are the latest arrivals at the driving ports in the
# layout-size netlist of the whole block, timed with the reserve on every
# crossing, plus a margin for the driver's own layout (make budget).
set budget_table {}
# The flow reads a copy of this file from its results folder
if {[info exists ::env(SDC_FILE)]} {
  source [file join [file dirname $::env(SDC_FILE)] budget_table.tcl]
} else {
  source [file join [file dirname [info script]] budget_table.tcl]
}

# ============================================================================
# Clock
# ============================================================================

create_clock -name $clk_name -period $clk_period [get_ports $clk_port]
set_clock_uncertainty -setup $setup_uncertainty [get_clocks $clk_name]
set_clock_uncertainty -hold  $hold_uncertainty  [get_clocks $clk_name]

# ============================================================================
# Port delays
# ============================================================================

# Port delays count from the clock at a flop of the unit, not at its clock
# port. Units on one balanced tree see the same leaf arrival, so a port timed
# from the clock port alone would take the whole insertion delay as hold
# margin to fix (thousands of hold buffers) and lose it again from setup.
# Before CTS the clock is ideal and the reference adds nothing.
proc sal_io_reference {} {
  foreach pin [all_registers -edge_triggered -clock_pins] {
    set cell [get_cells -of_objects $pin]
    if {[string match DFF* [get_property $cell ref_name]]} {
      return $pin
    }
  }
  error "boundary budget: no flop to time the ports from"
}

set io_clock [list -clock $clk_name -reference_pin [sal_io_reference]]
set inputs   [all_inputs -no_clocks]

set_input_delay  -max [expr {$reserve + $default_share}]    {*}$io_clock $inputs
set_input_delay  -min $input_min                            {*}$io_clock $inputs
set_output_delay -max [expr {$clk_period - $default_share - $setup_uncertainty}] {*}$io_clock \
  [all_outputs]
set_output_delay -min [expr {-$output_hold}]                {*}$io_clock [all_outputs]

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
    set_output_delay -max [expr {$clk_period - $share - $setup_uncertainty}] {*}$io_clock \
      [sal_budget_ports $driver_unit $driver_port]
  }
  foreach {receiver_unit receiver_port} $receivers {
    if {$design eq $receiver_unit} {
      set_input_delay -max [expr {$reserve + $share}] {*}$io_clock \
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
