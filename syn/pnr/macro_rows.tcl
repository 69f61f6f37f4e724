# Macros in rows of back-to-back pairs, each pin column facing a channel

# The register-file macros have all their signal pins in one column on M4
# along a side edge, and the router misses that column where it faces
# another macro or crowded cells. We therefore set each pin column in front
# of a channel as deep as MACRO_ROWS_HALO_X. The rows are cut to the same
# halo, so the channel stays free of cells and of the supply vias of the
# cell rows. The backs of a pair are MACRO_PLACE_HALO apart. A placement
# that breaks any of this stops the flow.

set block [ord::get_db_block]
set back_gap [lindex $::env(MACRO_PLACE_HALO) 0]
set channel $::env(MACRO_ROWS_HALO_X)

# Where the track of M5 lies against a pin column decides whether the router
# reaches it. In ar_acl_count at full size every macro whose pins faced left
# with a track 24 or 36 nm outside, or right with one 40 nm outside, kept
# hundreds of violations at its pins, and every one with 30 nm (left) or
# 16 nm (right) was clean but for one or two cut faults. We keep to these two.
set access_gap_left 0.030
set access_gap_right 0.016

proc to_dbu {microns} {
  return [expr {round($microns * [[ord::get_db_block] getDbUnitsPerMicron])}]
}

proc to_microns {value} {
  return [format %.3f [expr {double($value) / [[ord::get_db_block] getDbUnitsPerMicron]}]]
}

# Core and grids
set core [$block getCoreArea]
set core_x0 [$core xMin]
set core_y0 [$core yMin]
set core_x1 [$core xMax]
set core_y1 [$core yMax]
set site_width [[lindex [$block getRows] 0] getSpacing]

# Signal pins of a master, with the side they sit on when unturned
proc pin_column {master} {
  set x0 ""
  set x1 ""
  set y0 ""
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] in {POWER GROUND}} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set layer [[$box getTechLayer] getName]
        if {$x0 eq "" || [$box xMin] < $x0} { set x0 [$box xMin] }
        if {$x1 eq "" || [$box xMax] > $x1} { set x1 [$box xMax] }
        if {$y0 eq "" || [$box yMin] < $y0} {
          set y0 [$box yMin]
          set y0_center [expr {([$box yMin] + [$box yMax]) / 2}]
          set pin_layer $layer
        }
      }
    }
  }
  set width [$master getWidth]
  if {$x1 <= $width / 4} {
    set side left
  } elseif {$x0 >= 3 * $width / 4} {
    set side right
  } else {
    error "macro_rows: the signal pins of [$master getName] are not in one column along a side"
  }
  return [list $side $y0_center $pin_layer]
}

# Lowest origin at or above y that puts the pins on their layer's tracks
proc on_track {y pin_offset layer_name} {
  set layer [[ord::get_db_tech] findLayer $layer_name]
  set tracks [[ord::get_db_block] findTrackGrid $layer]
  set grid [$tracks getGridY]
  set origin [lindex $grid 0]
  set pitch [expr {[lindex $grid 1] - $origin}]
  set steps [expr {int(ceil(double($y + $pin_offset - $origin) / $pitch))}]
  return [expr {$origin + $steps * $pitch - $pin_offset}]
}

# Site-grid x at or right of x where the nearest track of the layer above the
# pins lies gap outside the pin column. A pin column starts at pin_edge from
# the macro's left edge and faces outward to the left or right.
proc on_access_track {x site_origin site_width pin_edge outward layer_name gap} {
  set tech [ord::get_db_tech]
  set upper [$tech findRoutingLayer [expr {[[$tech findLayer $layer_name] getRoutingLevel] + 1}]]
  set grid [[[ord::get_db_block] findTrackGrid $upper] getGridX]
  set origin [lindex $grid 0]
  set pitch [expr {[lindex $grid 1] - $origin}]
  for {set step 0} {$step < $pitch} {incr step} {
    set site_x [expr {$site_origin + (($x - $site_origin + $site_width - 1) / $site_width + $step) * $site_width}]
    set edge [expr {$site_x + $pin_edge}]
    if {$outward eq "left"} {
      set offset [expr {($edge - $origin) % $pitch}]
    } else {
      set offset [expr {($origin - $edge) % $pitch}]
    }
    if {$offset == $gap} {
      return $site_x
    }
  }
  error "macro_rows: no site puts a track of [$upper getName] [to_microns $gap] um outside the pins"
}

# Most the search above can move a macro: the sites to step through every
# offset against the track pitch
proc access_slack {site_width layer_name} {
  set tech [ord::get_db_tech]
  set upper [$tech findRoutingLayer [expr {[[$tech findLayer $layer_name] getRoutingLevel] + 1}]]
  set grid [[[ord::get_db_block] findTrackGrid $upper] getGridX]
  set pitch [expr {[lindex $grid 1] - [lindex $grid 0]}]
  set a [expr {$site_width % $pitch}]
  set b $pitch
  while {$a > 0} {
    lassign [list [expr {$b % $a}] $a] a b
  }
  return [expr {($pitch / $b) * $site_width}]
}

# Macros by master, in name order
set groups [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    dict lappend groups [$master getName] [$inst getName]
  }
}

# Width of a row of count macros at the least spacing, with room for the
# sites that each one may move to meet its track
proc row_width {count width back_gap channel slack} {
  set backs [expr {$count / 2}]
  set channels [expr {($count + 1) / 2 - 1}]
  return [expr {$count * ($width + $slack) + $backs * [to_dbu $back_gap] \
    + ($channels + 1) * 2 * [to_dbu $channel]}]
}

# Rows of each master, with the macros shared evenly among them
set rows {}
foreach master_name [lsort [dict keys $groups]] {
  set names [lsort -dictionary [dict get $groups $master_name]]
  set master [[ord::get_db] findMaster $master_name]
  set width [$master getWidth]
  set slack [access_slack $site_width [lindex [pin_column $master] 2]]
  set per_row 0
  while {$per_row < [llength $names] \
         && [row_width [expr {$per_row + 1}] $width $back_gap $channel $slack] <= $core_x1 - $core_x0} {
    incr per_row
  }
  if {$per_row == 0} {
    error "macro_rows: a $master_name and its channels are wider than the core"
  }
  set row_count [expr {int(ceil(double([llength $names]) / $per_row))}]
  set per_row [expr {int(ceil(double([llength $names]) / $row_count))}]
  for {set first 0} {$first < [llength $names]} {incr first $per_row} {
    lappend rows [list $master_name [lrange $names $first [expr {$first + $per_row - 1}]]]
  }
}

# Rows spread evenly over the core height
set height_sum 0
foreach row $rows {
  incr height_sum [[[ord::get_db] findMaster [lindex $row 0]] getHeight]
}
set row_gap [expr {($core_y1 - $core_y0 - $height_sum) / ([llength $rows] + 1)}]
if {$row_gap < [to_dbu $channel]} {
  error "macro_rows: [llength $rows] rows of macros leave [to_microns $row_gap] um between them, less than the channel; the core is too small"
}

# Pairs along each row, the spare width shared among the channels and ends
set placed {}
set y [expr {$core_y0 + $row_gap}]
foreach row $rows {
  lassign $row master_name names
  set master [[ord::get_db] findMaster $master_name]
  set width [$master getWidth]
  set height [$master getHeight]
  lassign [pin_column $master] side pin_offset pin_layer
  set slack [access_slack $site_width $pin_layer]
  set count [llength $names]
  set spare [expr {$core_x1 - $core_x0 - [row_width $count $width $back_gap $channel $slack]}]
  set channels [expr {($count + 1) / 2 - 1}]
  set share [expr {$spare / ($channels + 2)}]
  set row_y [on_track $y $pin_offset $pin_layer]

  # The first macro of a pair has its pins on the left, the second on the right
  set x [expr {$core_x0 + [to_dbu $channel] + $share}]
  set index 0
  foreach name $names {
    set pins_left [expr {$index % 2 == 0}]
    if {$pins_left == ($side eq "left")} {
      set orientation R0
    } else {
      set orientation MY
    }
    if {$pins_left} {
      set x [on_access_track $x $core_x0 $site_width 0 left $pin_layer [to_dbu $access_gap_left]]
    } else {
      set x [on_access_track $x $core_x0 $site_width $width right $pin_layer [to_dbu $access_gap_right]]
    }
    place_macro -macro_name $name -location [list [to_microns $x] [to_microns $row_y]] \
      -orientation $orientation -exact
    [$block findInst $name] setPlacementStatus LOCKED
    lappend placed [list $name [expr {$pins_left ? "left" : "right"}]]
    if {$pins_left} {
      set x [expr {$x + $width + [to_dbu $back_gap]}]
    } else {
      set x [expr {$x + $width + 2 * [to_dbu $channel] + $share}]
    }
    incr index
  }
  set y [expr {$row_y + $height + $row_gap}]
}

# Check what was placed: inside the core, pins where they should be, and
# the channel in front of each pin column clear of every other macro
set boxes [dict create]
foreach item $placed {
  set inst [$block findInst [lindex $item 0]]
  set box [$inst getBBox]
  dict set boxes [lindex $item 0] [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
}
foreach item $placed {
  lassign $item name pins
  lassign [dict get $boxes $name] x0 y0 x1 y1
  if {$x0 < $core_x0 || $y0 < $core_y0 || $x1 > $core_x1 || $y1 > $core_y1} {
    error "macro_rows: $name lies outside the core"
  }
  set inst [$block findInst $name]
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
      continue
    }
    set pin [$iterm getBBox]
    if {($pins eq "left" && [$pin xMax] > $x0 + ($x1 - $x0) / 4) \
        || ($pins eq "right" && [$pin xMin] < $x1 - ($x1 - $x0) / 4)} {
      error "macro_rows: pin [[$iterm getMTerm] getName] of $name is not on its $pins side"
    }
  }
  if {$pins eq "left"} {
    set clear [list [expr {$x0 - [to_dbu $channel]}] $y0 $x0 $y1]
  } else {
    set clear [list $x1 $y0 [expr {$x1 + [to_dbu $channel]}] $y1]
  }
  if {[lindex $clear 0] < $core_x0 || [lindex $clear 2] > $core_x1} {
    error "macro_rows: the channel in front of $name runs out of the core"
  }
  dict for {other other_box} $boxes {
    if {$other eq $name} {
      continue
    }
    lassign $other_box ox0 oy0 ox1 oy1
    if {$ox0 < $x1 && $ox1 > $x0 && $oy0 < $y1 && $oy1 > $y0} {
      error "macro_rows: $name overlaps $other"
    }
    if {$ox0 < [lindex $clear 2] && $ox1 > [lindex $clear 0] && $oy0 < $y1 && $oy1 > $y0} {
      error "macro_rows: $other stands in the channel in front of $name"
    }
  }
  puts "macro_rows: $name at [to_microns $x0] [to_microns $y0] [$inst getOrient], pins $pins"
}
puts "macro_rows: [llength $placed] macros in [llength $rows] rows, channel $channel um, [to_microns $row_gap] um between rows"
