# Corner timing and route report

set ::corner_report_file $::env(REPORTS_DIR)/6_corners.rpt

proc report_line {text} {
  set channel [open $::corner_report_file a]
  puts $channel $text
  close $channel
}

file delete $::corner_report_file

# Sum cell area and count cells, fill and taps left out
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE BLOCK}} {
    incr cells
    set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
report_line "== design"
report_line [format "cells %d" $cells]
report_line [format "area_um2 %.1f" $area]
report_line [format "utilization_percent %.1f" [expr {100.0 * $area / $core_area}]]

# Count signal nets with two or more pins and those with wires
set nets 0
set routed 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
report_line [format "signal_nets %d" $nets]
report_line [format "routed_nets %d" $routed]

# List the worst and every failing endpoint at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    report_line "== $corner $check worst"
    report_checks -path_delay $delay -scenes $corner -format end \
      -group_path_count 1 -endpoint_path_count 1 -digits 1 -no_line_splits >> $::corner_report_file
    report_line "== $corner $check failing"
    report_checks -path_delay $delay -scenes $corner -format end -slack_max -0.0001 \
      -group_path_count 1000000 -endpoint_path_count 1 -digits 1 -no_line_splits >> $::corner_report_file
  }
}

# Report the worst hold path to an output at each corner
# Its required time shows the output hold margin of the constraints.
foreach corner $::env(CORNERS) {
  report_line "== $corner hold output"
  report_checks -path_delay min -to [all_outputs] -scenes $corner -format end \
    -group_path_count 1 -endpoint_path_count 1 -digits 1 -no_line_splits >> $::corner_report_file
}
report_line "== end"
