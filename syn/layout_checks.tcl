# ============================================================================
# layout_checks.tcl : routing and slack per corner after the final report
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
