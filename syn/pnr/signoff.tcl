# Sign-off of a routed unit, run by the flow after its final report

# Figures are written to signoff.txt, one "name value" line each, then the
# verdict. A figure that cannot be measured is written as "none" and fails.
set unit $::env(DESIGN_NICKNAME)
set figures [dict create]
set failures {}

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

# Timing at both corners
foreach corner {WC BC} {
  dict set figures setup_wns_$corner [worst_slack $corner max]
  dict set figures setup_tns_$corner [total_negative_slack $corner max]
  dict set figures hold_wns_$corner [worst_slack $corner min]
  dict set figures hold_tns_$corner [total_negative_slack $corner min]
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
dict set figures cells $cells
dict set figures macros $macros
dict set figures cell_area_um2 [format %.1f $cell_area]
dict set figures utilization_percent [format %.1f [expr {100.0 * $cell_area / $core_area}]]
dict set figures die_um [format %.2fx%.2f \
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
dict set figures routed_nets $routed
dict set figures unrouted_nets $unrouted

# Design rules of the finished layout, fill cells included. The check stores
# no marker category when it finds nothing, so its report must exist as well.
set drc_report $::env(REPORTS_DIR)/signoff_drc.rpt
file delete $drc_report
drt::check_drc -output_file $drc_report -marker_name SIGNOFF
set category [$block findMarkerCategory SIGNOFF]
if {![file exists $drc_report]} {
  dict set figures drc_violations none
} elseif {$category eq "NULL"} {
  dict set figures drc_violations 0
} else {
  dict set figures drc_violations [$category getMarkerCount]
}

# Rules of a pass
proc need {name test rule} {
  upvar figures figures failures failures
  set value [dict get $figures $name]
  if {![string is double -strict $value]} {
    lappend failures "$name was not measured"
  } elseif {![expr $test]} {
    lappend failures "$name is $value, must be $rule"
  }
}
foreach corner {WC BC} {
  need setup_wns_$corner {$value >= 0} "0 or more"
  need hold_wns_$corner {$value >= 0} "0 or more"
}
need unrouted_nets {$value == 0} 0
need routed_nets {$value > 0} "more than 0"
need drc_violations {$value == 0} 0
need cells {$value > 0} "more than 0"

set handle [open $::env(REPORTS_DIR)/signoff.txt w]
dict for {name value} $figures {
  puts $handle "$name $value"
}
foreach failure $failures {
  puts $handle "failed $failure"
}
puts $handle "verdict [expr {[llength $failures] ? {FAIL} : {PASS}}] $unit"
close $handle
