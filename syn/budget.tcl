# ============================================================================
# budget.tcl : connection budgets from the layout-size block netlist
# ============================================================================

# Usage: sta -no_init -exit syn/budget.tcl, with NETLIST (the block's top
# module), UNIT_NETLISTS (the units as make pnr synthesizes them), LIBS, SDC
# and TABLE in the environment. Every net from an output of one unit to
# inputs of others gets the reserve as a net delay, so the composed paths
# below carry it once per crossing. The driver's share of each connection is
# the latest arrival at the driving unit's output plus a margin for its
# layout, and never less than the floor below.

foreach lib $::env(LIBS) { read_liberty $lib }
foreach netlist $::env(UNIT_NETLISTS) { read_verilog $netlist }
read_verilog $::env(NETLIST)
link_design sal_home_node
set ::env(DESIGN_NAME) sal_home_node
read_sdc $::env(SDC)

set margin 100
set step   10

# Every output must hold 80 ps at BC, so hold repair puts about 90 ps of
# buffers at WC behind a flop that drives a port. A flop-driven output
# measured 211 ps at WC after repair, so no share is below that plus the
# margin.
set hold_floor 300

# Units and their module names
set units {}
foreach cell [get_cells *] {
  if {[get_property $cell is_hierarchical]} {
    dict set units [get_full_name $cell] [get_property $cell ref_name]
  }
}

proc sal_module {units instance} {
  return [dict get $units $instance]
}

proc sal_port_name {pin} {
  regsub {^.*/} [get_full_name $pin] {} name
  regsub {\[[0-9]+\]$} $name {} name
  return $name
}

proc sal_pin_instance {pin} {
  regsub {/[^/]*$} [get_full_name $pin] {} instance
  return $instance
}

# Leaf pins of a unit port
proc sal_leaf_pins {pin direction} {
  set leaves {}
  set net [get_nets -quiet [get_full_name $pin]]
  if {$net eq ""} {
    return {}
  }
  foreach leaf [get_pins -quiet -of_objects $net] {
    if {![get_property $leaf is_hierarchical] && [get_property $leaf direction] eq $direction} {
      lappend leaves $leaf
    }
  }
  return $leaves
}

# Crossings
set crossings {}
foreach instance [dict keys $units] {
  foreach pin [get_pins -quiet $instance/*] {
    if {[get_property $pin direction] ne "output"} continue
    set net [get_nets -quiet -of_objects $pin]
    if {$net eq ""} continue
    set drivers [sal_leaf_pins $pin output]
    if {[llength $drivers] != 1} continue
    set receivers {}
    set leaves    {}
    foreach load [get_pins -quiet -of_objects $net] {
      set load_instance [sal_pin_instance $load]
      if {$load_instance eq $instance || ![dict exists $units $load_instance]} continue
      if {[get_property $load direction] ne "input"} continue
      foreach leaf [sal_leaf_pins $load input] {
        lappend leaves $leaf
      }
      lappend receivers [list [sal_module $units $load_instance] [sal_port_name $load]]
    }
    if {[llength $receivers] > 0} {
      lappend crossings [list [sal_module $units $instance] [sal_port_name $pin] [lindex $drivers 0] \
                           $receivers $leaves]
    }
  }
}
puts "budget: [llength $crossings] unit output bits drive other units"

# A crossing through a cell of the top level lies in no unit's share, so the
# top level may hold no cell with an input (tie cells have none)
set glue {}
foreach cell [get_cells *] {
  if {[get_property $cell is_hierarchical]} continue
  foreach pin [get_pins -quiet -of_objects $cell] {
    if {[get_property $pin direction] eq "input"} {
      lappend glue "[get_full_name $cell] ([get_property $cell ref_name])"
      break
    }
  }
}
if {[llength $glue] > 0} {
  puts "budget: error: [llength $glue] top-level cells lie between units: [join $glue {, }]"
  exit 1
}
puts "budget: no logic at the top level"

proc sal_arrival {pin} {
  return [expr {max([get_property $pin arrival_max_rise], [get_property $pin arrival_max_fall])}]
}

# Every bit of a port reaches its receivers at the port's share plus the
# reserve, which is the input delay the table gives the receiving unit. A
# unit that passes an input on to an output thus gets the margin for its own
# layout on top of the driver's. Later arrivals downstream can raise other
# ports, so this repeats until no share changes. A constant output has no
# arrival and keeps the default split.
set shares [dict create]
for {set round 1} {$round <= 10} {incr round} {
  set latest [dict create]
  foreach crossing $crossings {
    lassign $crossing module port driver receivers leaves
    set arrival [sal_arrival $driver]
    if {$arrival < 0 || $arrival > $clk_period} continue
    set key [list $module $port]
    if {![dict exists $latest $key] || [dict get $latest $key] < $arrival} {
      dict set latest $key $arrival
    }
  }
  set next [dict map {key arrival} $latest {
    expr {int(ceil(max($arrival + $margin, $hold_floor) / $step)) * $step}
  }]
  if {$next eq $shares} {
    break
  }
  set shares $next
  foreach crossing $crossings {
    lassign $crossing module port driver receivers leaves
    set key [list $module $port]
    if {![dict exists $latest $key]} continue
    set delay [expr {$reserve + [dict get $shares $key] - [sal_arrival $driver]}]
    foreach leaf $leaves {
      set_assigned_delay -net -from $driver -to $leaf $delay
    }
  }
}
puts "budget: shares settled after $round rounds"

# Composed paths
puts "=== composed paths failing with the reserve on every crossing"
report_checks -path_delay max -group_path_count 200 -endpoint_path_count 1 -format end -slack_max 0
report_checks -path_delay max -group_path_count 3 -format full

set loads [dict create]
foreach crossing $crossings {
  lassign $crossing module port driver receivers leaves
  set key [list $module $port]
  foreach receiver $receivers {
    if {![dict exists $loads $key] || [lsearch -exact [dict get $loads $key] $receiver] < 0} {
      dict lappend loads $key $receiver
    }
  }
}

set table [open $::env(TABLE) w]
puts $table "# Generated by syn/budget.tcl from the netlist of make synth SIZE=layout"
puts $table "# (make budget). Driving unit, port, share in ps, receiving unit and port."
puts $table "set budget_table {"
foreach key [lsort [dict keys $shares]] {
  lassign $key module port
  set receivers [join [lmap receiver [lsort -unique [dict get $loads $key]] {join $receiver " "}] " "]
  puts $table [format "  %-18s %-28s %5d {%s}" $module $port [dict get $shares $key] $receivers]
}
puts $table "}"
close $table
puts "budget: [dict size $shares] connections written to $::env(TABLE)"
