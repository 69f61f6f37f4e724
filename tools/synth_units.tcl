# Synthesis with each unit kept as a module, reported unit by unit

array set opt {
  -top {} -list {} -sdc {} -out . -mem_bits 4096 -threads 8
  -lib {} -dont_use {} -blackbox {} -keep {} -path {} -report {}
}
foreach {name value} $argv {
  if {![info exists opt($name)]} {error "unknown option $name"}
  if {$name in {-lib -dont_use -blackbox -keep -path -report}} {
    lappend opt($name) $value
  } else {
    set opt($name) $value
  }
}

proc list_files {list_file} {
  set files {}
  set handle [open $list_file]
  foreach line [split [read $handle] "\n"] {
    set line [string trim [regsub {//.*$} $line {}]]
    if {$line ne ""} {lappend files $line}
  }
  close $handle
  return $files
}

# Libraries and settings
foreach lib $opt(-lib) {read_liberty $lib}
set_dont_use $opt(-dont_use)
set_thread_count $opt(-threads)
set_memory_limit $opt(-mem_bits)
set_reset_inputs rst_n
set_design_rules -same_polarity
set_keep_hierarchy {*}$opt(-keep)

# Buffer the trees to 4 or more register and macro pins in the netlist, so that
# report_checks times the address and data fan-out of the tiled table RAMs.
set_layout_estimate -figures {pin_trees 4}

# Build
set read_options {}
foreach box $opt(-blackbox) {lappend read_options -blackbox $box}
read_rtl -top $opt(-top) {*}$read_options [list_files $opt(-list)]
read_sdc $opt(-sdc)
synthesize
write_netlist $opt(-out)/$opt(-top).v

# Whole design
report_results
report_checks -path_count 40 -format end

# Kept instances, one line each, then their worst paths. Instances named by
# -report sit below a top-level unit and are reported after them.
set units {}
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  set cut [string first / $name]
  if {$cut > 0} {dict set units [string range $name 0 [expr {$cut - 1}]] 1}
}
set units [concat [lsort [dict keys $units]] $opt(-report)]
foreach unit $units {
  set cells [get_cells -quiet "$unit/*"]
  if {[llength $cells] == 0} {
    puts "unit $unit not found"
    continue
  }
  set registers [get_cells -filter "ref_name =~ DFF*" "$unit/*"]
  puts "unit $unit cells [llength $cells] registers [llength $registers]"
  report_checks -to $cells -format end
}
foreach unit $units {
  set cells [get_cells -quiet "$unit/*"]
  if {[llength $cells] == 0} continue
  puts "=== worst path ending in $unit"
  report_checks -to $cells
}

# Paths between two instances, given as FROM=TO
foreach pair $opt(-path) {
  lassign [split $pair =] from to
  puts "=== worst path from $from to $to"
  report_checks -from [get_cells "$from/*"] -to [get_cells "$to/*"]
}

stat
