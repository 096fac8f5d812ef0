# ============================================================================
# layout_checks.tcl : routing, slack and constraints after the final report
# ============================================================================

set report_file [file join $::env(REPORTS_DIR) 6_layout_checks.rpt]
set report [open $report_file w]

puts $report "routed [design_is_routed]"

# Worst slack per corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack \
      -group_path_count 1]
    if { [llength $paths] == 0 } {
      continue
    }
    set path [lindex $paths 0]
    puts $report [format "slack %s %s %s %s" $corner $check \
      [sta::format_time [$path slack] 1] [get_full_name [$path pin]]]
  }
}

# Port delays
# No command returns the delays set on one port, so the constraints are written
# out with write_sdc and sourced again into a child interpreter that records
# each clocked set_input_delay and set_output_delay and ignores the rest.
set sdc_channel [file tempfile sdc_file layout_checks.sdc]
close $sdc_channel
write_sdc -no_timestamp $sdc_file

set reader [interp create]
$reader eval {
  set delays {input {} output {}}

  proc unknown {args} {}
  proc get_ports {names} { return $names }
  proc get_clocks {names} { return $names }
  proc get_pins {names} { return $names }
  proc set_input_delay {args} { record_delay input $args }
  proc set_output_delay {args} { record_delay output $args }

  proc record_delay {direction words} {
    global delays
    set edges   {rise fall}
    set limits  {min max}
    set clocked 0
    for {set index 0} {$index < [llength $words] - 1} {incr index} {
      switch -- [lindex $words $index] {
        -rise          { set edges rise }
        -fall          { set edges fall }
        -min           { set limits min }
        -max           { set limits max }
        -clock         { set clocked 1; incr index }
        -reference_pin { incr index }
      }
    }
    if {!$clocked} {
      return
    }
    foreach port [lindex $words end] {
      foreach edge $edges {
        foreach limit $limits {
          dict set delays $direction $port "$edge $limit" 1
        }
      }
    }
  }
}
$reader eval [list source $sdc_file]
set port_delays [$reader eval {set delays}]
interp delete $reader
file delete $sdc_file

foreach {direction ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
  set missing {}
  foreach port $ports {
    set name [get_full_name $port]
    foreach key {{rise min} {rise max} {fall min} {fall max}} {
      if {![dict exists $port_delays $direction $name $key]} {
        lappend missing $name
        break
      }
    }
  }
  puts $report [string trim [format "%s_delay_missing %d %s" $direction \
    [llength $missing] [lindex $missing 0]]]
}

# Unconstrained endpoints
set unconstrained {}
foreach error [sta::check_timing_cmd 0 0 0 0 1 0 0] {
  lappend unconstrained {*}[lrange $error 1 end]
}
puts $report [string trim [format "unconstrained %d %s" [llength $unconstrained] \
  [lindex $unconstrained 0]]]

# Size
set block [ord::get_db_block]
set cells 0
set cell_area 0.0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if { [$master isFiller] || [$master getType] eq "CORE_WELLTAP" || [$master isEndCap] } {
    continue
  }
  incr cells
  set cell_area [expr { $cell_area + [ord::dbu_to_microns [$master getWidth]] \
    * [ord::dbu_to_microns [$master getHeight]] }]
}
set core [$block getCoreArea]
set core_area [expr { [ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]] }]
puts $report [format "cells %d" $cells]
puts $report [format "area %.1f" $cell_area]
puts $report [format "core %.1f" $core_area]
puts $report [format "utilization %.1f" [expr { 100.0 * $cell_area / $core_area }]]

close $report
