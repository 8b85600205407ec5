# figures that the layout table needs, in one file that scripts/pnr_report.py reads
set report_file [file join $::env(REPORTS_DIR) 6_layout.rpt]
set handle [open $report_file w]

# cells and area, physical-only cells left out
set block [ord::get_db_block]
set physical_only [find_physical_only_masters]
set cells 0
set cell_area 0.0
set units [[$block getDb] getDbuPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getName] in $physical_only} {
    continue
  }
  incr cells
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / ($units * $units)}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($units * $units)}]
puts $handle [format "cells %d" $cells]
puts $handle [format "area %.1f" $cell_area]
puts $handle [format "utilization %.2f" [expr {100.0 * $cell_area / $core_area}]]

# worst slack of each check at each corner, on the extracted parasitics
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack -group_path_count 1]
    if {[llength $paths] == 0} {
      puts $handle "slack $corner $check none"
    } else {
      puts $handle [format "slack %s %s %.2f" $corner $check [get_property [lindex $paths 0] slack]]
    }
  }
}

# signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $handle "unrouted $unrouted"

close $handle
