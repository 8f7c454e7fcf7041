# RAM MACRO COLUMNS
# The register files and RAM tiles have every signal pin on one vertical
# edge. Left to itself the macro placer packs them 1 to 3 um apart with pins
# facing each other, and the router cannot reach those pins. They are placed
# here in columns against the left and right core edges instead, with the
# pins facing the core and a routing channel beside every pin edge.
set channel 12.0
set gap 2.0

# The macro is put where its pin centres fall on the M5 tracks (offset 12 nm,
# pitch 48 nm) and the M4 tracks, so the router can drop a via on each pin.
# Off that grid the router left hundreds of spacing faults at the pin edges.
set pitch 0.048
set track_offset 0.012

proc pin_centre {master dbu} {
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        return [expr {([$box xMin] + [$box xMax]) / 2.0 / $dbu}]
      }
    }
  }
  error "macro_place: [$master getName] has no signal pin"
}

set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {double([$core xMin]) / $dbu + $gap}]
set core_right [expr {double([$core xMax]) / $dbu - $gap}]
set core_bottom [expr {double([$core yMin]) / $dbu + $gap}]
set core_top [expr {double([$core yMax]) / $dbu - $gap}]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [[$inst getMaster] getName] [$inst getName] $inst]
  }
}
set macros [lsort -index 1 [lsort -index 0 $macros]]

# Columns alternate between the two sides and move inwards. A column on the
# left is mirrored so that its pins face right.
set column 0
set left_edge $core_left
set right_edge $core_right
set y $core_bottom
set column_width 0.0

proc next_column {} {
  upvar column column left_edge left_edge right_edge right_edge y y
  upvar column_width column_width core_bottom core_bottom channel channel
  if {$column % 2 == 0} {
    set left_edge [expr {$left_edge + $column_width + $channel}]
  } else {
    set right_edge [expr {$right_edge - $column_width - $channel}]
  }
  incr column
  set y $core_bottom
  set column_width 0.0
}

foreach entry $macros {
  set inst [lindex $entry 2]
  set master [$inst getMaster]
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]

  set y [expr {ceil($y / $pitch) * $pitch}]
  if {$y + $height > $core_top} {
    next_column
    set y [expr {ceil($y / $pitch) * $pitch}]
  }
  if {$left_edge + $width + $channel > $right_edge - $width} {
    error "macro_place: the core has no room for another column of macros"
  }

  set centre [pin_centre $master $dbu]
  if {$column % 2 == 0} {
    set offset [expr {fmod($track_offset + $centre - $width, $pitch) + $pitch}]
    set x [expr {ceil(($left_edge - $offset) / $pitch) * $pitch + $offset}]
    set orientation MY
  } else {
    set offset [expr {fmod($track_offset - $centre, $pitch) + $pitch}]
    set x [expr {floor(($right_edge - $width - $offset) / $pitch) * $pitch + $offset}]
    set orientation R0
  }
  place_macro -macro_name [$inst getName] -location [list [format %.3f $x] [format %.3f $y]] \
    -orientation $orientation -exact

  set y [expr {$y + $height + $gap}]
  if {$width > $column_width} {
    set column_width $width
  }
}
