# Sign-off figures of a routed unit, one "name value" line each. The flow runs
# this after its final report, with the routed design, its extracted
# parasitics and both corners loaded.

set report_file $::env(REPORTS_DIR)/signoff.txt
set figures {}

proc worst_slack {corner delay} {
  set paths [find_timing_paths -corner $corner -path_delay $delay \
    -sort_by_slack -group_path_count 1]
  if {[llength $paths] == 0} {
    return none
  }
  return [format %.1f [get_property [lindex $paths 0] slack]]
}

proc total_negative_slack {corner delay} {
  set total 0.0
  foreach path [find_timing_paths -corner $corner -path_delay $delay \
                  -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1] {
    set total [expr {$total + [get_property $path slack]}]
  }
  return [format %.1f $total]
}

# Timing, setup and hold at each corner
foreach corner {WC BC} {
  lappend figures setup_wns_$corner [worst_slack $corner max]
  lappend figures setup_tns_$corner [total_negative_slack $corner max]
  lappend figures hold_wns_$corner [worst_slack $corner min]
  lappend figures hold_tns_$corner [total_negative_slack $corner min]
}

# Cells and area, without fill and tap cells
set block [ord::get_db_block]
set microns [$block getDbUnitsPerMicron]
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight]}]
}
set cell_area [expr {$cell_area / $microns / $microns}]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $microns / $microns}]
set die [$block getDieArea]
lappend figures cells $cells
lappend figures macros $macros
lappend figures cell_area_um2 [format %.1f $cell_area]
lappend figures utilization_percent [format %.1f [expr {100.0 * $cell_area / $core_area}]]
lappend figures die_um [format %.2fx%.2f \
  [expr {double([$die dx]) / $microns}] [expr {double([$die dy]) / $microns}]]

# Routing. A signal net with two or more pins must have wires.
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
lappend figures routed_nets $routed
lappend figures unrouted_nets $unrouted

# Design rules of the finished layout, filler cells included
drt::check_drc -output_file $::env(REPORTS_DIR)/signoff_drc.rpt -marker_name SIGNOFF
set category [$block findMarkerCategory SIGNOFF]
if {$category eq "NULL"} {
  lappend figures drc_violations 0
} else {
  lappend figures drc_violations [$category getMarkerCount]
}

set handle [open $report_file w]
foreach {name value} $figures {
  puts $handle "$name $value"
}
close $handle
