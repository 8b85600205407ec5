# figures that the layout table needs, in one file that scripts/pnr_report.py reads
set report_file [file join $::env(REPORTS_DIR) 6_layout.rpt]
set handle [open $report_file w]

# cells, macros and area, physical-only cells left out
set block [ord::get_db_block]
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
set cell_area 0.0
set units [[$block getDb] getDbuPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getName] in $physical_only} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / ($units * $units)}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($units * $units)}]
set die [$block getDieArea]
puts $handle [format "cells %d" $cells]
puts $handle [format "macros %d" $macros]
puts $handle [format "area %.1f" $cell_area]
puts $handle [format "die %.1f %.1f" [expr {double([$die dx]) / $units}] [expr {double([$die dy]) / $units}]]
puts $handle [format "utilization %.2f" [expr {100.0 * $cell_area / $core_area}]]

# worst and total negative slack of each check at each corner, then its three worst paths
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst [worst_slack -$delay -scene $corner]
    set total [total_negative_slack -$delay -scene $corner]
    puts $handle [format "slack %s %s %.2f %.2f" $corner $check $worst $total]
    set paths [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack -group_path_count 3 \
      -endpoint_path_count 1]
    foreach path [lrange $paths 0 2] {
      puts $handle [format "path %s %s %.2f %s %s" $corner $check [get_property $path slack] \
        [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
    }
  }
}

# 1PPS and event pins to the first flop of their synchronizer at each corner: the data path's delay,
# its required time and slack under the SDC's maximum delay, and the earliest and latest clock
# arrival at that flop over both corners
foreach port [get_ports {i_pps i_event[*]}] {
  foreach corner $::env(CORNERS) {
    set path [lindex [find_timing_paths -from $port -path_delay max -scenes $corner] 0]
    if {$path eq ""} {
      puts $handle [format "input %s %s none" $corner [get_full_name $port]]
      continue
    }
    set clock_pin [get_property $path endpoint_clock_pin]
    puts $handle [format "input %s %s %.2f %.2f %.2f %.2f %.2f %s" $corner [get_full_name $port] \
      [get_property $path arrival] [get_property $path required] [get_property $path slack] \
      [get_property $clock_pin arrival_min_rise] [get_property $clock_pin arrival_max_rise] \
      [get_full_name [get_property $path endpoint]]]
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
