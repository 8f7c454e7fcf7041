# REGISTER FILE COLUMNS
# Every signal pin of the register files and RAM tiles sits on one vertical
# edge, on M4. The macro placer packs them with that edge 1 to 4 um from the
# next macro, and the router then fails at the pins. The macros are placed
# here in columns from both core edges inwards, pins facing the middle, with
# a routing channel in front of every pin edge.
set channel [expr {[info exists ::env(XRT_MACRO_CHANNEL)] ? $::env(XRT_MACRO_CHANNEL) : 12.0}]
set edge_gap 4.0
set stack_gap 2.0

# PIN STRIPS
# M5 is kept off a strip along the pin edge of each register file, from
# 0.5 um outside the macro to 30 nm inside it. Without it the router stacks
# its vias on the pin column and beside it and leaves cut and end-of-line
# faults there. With it every pin is entered on its own M4 track from the
# channel. The RAM tiles get no strip, because their M4 obstruction covers
# the pins and leaves a via as the only way in.
set strip_outside 0.5
set strip_inside 0.03

# Every pin is 24 nm square with the macro's own supply pins 24 nm inside
# it, so an access via may not reach past the pin into the macro. The macro
# is put where an M5 track runs 1 nm inside the outer edge of its pins,
# which keeps the via's M4 enclosure within the pin, and the next track
# misses the pin. The pins also sit on the M4 tracks.
set pitch 0.048
set track_offset 0.012
set track_inset [expr {[info exists ::env(XRT_MACRO_TRACK_INSET)] ? $::env(XRT_MACRO_TRACK_INSET) : 0.001}]

set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set m5 [[ord::get_db_tech] findLayer M5]

proc microns {value} {
  return [expr {double($value) / $::dbu}]
}

proc snap_up {value grid offset} {
  return [expr {ceil(($value - $offset) / $grid - 1e-6) * $grid + $offset}]
}

proc snap_down {value grid offset} {
  return [expr {floor(($value - $offset) / $grid + 1e-6) * $grid + $offset}]
}

# Outer edge and centre height of the first signal pin, in the master's
# own frame
proc pin_position {master} {
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        return [list [microns [$box xMin]] [microns [expr {([$box yMin] + [$box yMax]) / 2.0}]]]
      }
    }
  }
  error "macro_place: [$master getName] has no signal pin"
}

# Whether an M4 wire can reach the pins from outside, past the obstruction
proc planar_access {master pin_x} {
  foreach box [$master getObstructions] {
    if {[[$box getTechLayer] getName] eq "M4" && [microns [$box xMin]] <= $pin_x} {
      return 0
    }
  }
  return 1
}

# MEMORIES TO SIDES
# The tiles of one memory stay together on one side. The largest memories
# are dealt first, each to the side with fewer tiles so far. A memory with
# more than half of all tiles is split between the sides instead, to keep
# the logic between them in the middle of the die.
set groups [dict create]
set tiles 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    regsub {\.g_macros\..*$} [$inst getName] {} memory
    dict lappend groups $memory $inst
    incr tiles
  }
}
set order {}
dict for {memory insts} $groups {
  lappend order [list $memory [llength $insts]]
}
set order [lsort -integer -decreasing -index 1 [lsort -dictionary -index 0 $order]]

set sides {left {} right {}}
foreach entry $order {
  lassign $entry memory count
  set insts [lsort -dictionary -command {apply {{a b} {string compare [$a getName] [$b getName]}}} \
    [dict get $groups $memory]]
  set side [expr {[llength [dict get $sides left]] <= [llength [dict get $sides right]] ? "left" : "right"}]
  if {2 * $count > $tiles} {
    set half [expr {($count + 1) / 2}]
    dict lappend sides left {*}[lrange $insts 0 [expr {$half - 1}]]
    dict lappend sides right {*}[lrange $insts $half end]
  } else {
    dict lappend sides $side {*}$insts
  }
}

set core [$block getCoreArea]
set bottom [expr {[microns [$core yMin]] + $edge_gap}]
set top [expr {[microns [$core yMax]] - $edge_gap}]
set edge(left) [expr {[microns [$core xMin]] + $edge_gap}]
set edge(right) [expr {[microns [$core xMax]] - $edge_gap}]
set used(left) 0.0
set used(right) 0.0

# COLUMNS
# Columns on the left are mirrored so that their pins face right, columns on
# the right keep their pins on the left. Each new column starts a channel
# further in from the one before.
set columns 0
foreach side {left right} {
  set y $bottom
  set width_here 0.0
  if {[llength [dict get $sides $side]] > 0} {
    incr columns
  }
  foreach inst [dict get $sides $side] {
    set master [$inst getMaster]
    set width [microns [$master getWidth]]
    set height [microns [$master getHeight]]
    lassign [pin_position $master] pin_x pin_y

    set y [expr {[snap_up [expr {$y + $pin_y}] $pitch $track_offset] - $pin_y}]
    if {$y + $height > $top} {
      set used($side) [expr {$used($side) + $width_here + $channel}]
      set width_here 0.0
      incr columns
      set y [expr {[snap_up [expr {$bottom + $pin_y}] $pitch $track_offset] - $pin_y}]
    }
    set width_here [expr {max($width_here, $width)}]

    if {$side eq "left"} {
      set track_from_origin [expr {$width - $pin_x - $track_inset}]
      set start [expr {$edge(left) + $used(left)}]
      set x [expr {[snap_up [expr {$start + $track_from_origin}] $pitch $track_offset] - $track_from_origin}]
      set orientation MY
    } else {
      set track_from_origin [expr {$pin_x + $track_inset}]
      set end [expr {$edge(right) - $used(right)}]
      set x [expr {[snap_down [expr {$end - $width + $track_from_origin}] $pitch $track_offset] - $track_from_origin}]
      set orientation R0
    }

    place_macro -macro_name [$inst getName] -location [list [format %.3f $x] [format %.3f $y]] \
      -orientation $orientation -exact
    $inst setPlacementStatus LOCKED
    set y [expr {$y + $height + $stack_gap}]

    if {[planar_access $master $pin_x]} {
      set box [$inst getBBox]
      if {$side eq "left"} {
        set strip_left [expr {[microns [$box xMax]] - $strip_inside}]
        set strip_right [expr {[microns [$box xMax]] + $strip_outside}]
      } else {
        set strip_left [expr {[microns [$box xMin]] - $strip_outside}]
        set strip_right [expr {[microns [$box xMin]] + $strip_inside}]
      }
      odb::dbObstruction_create $block $m5 [ord::microns_to_dbu $strip_left] [$box yMin] \
        [ord::microns_to_dbu $strip_right] [$box yMax]
    }
  }
  set used($side) [expr {$used($side) + $width_here}]
}

# The middle keeps at least a channel's width for the logic
if {$edge(left) + $used(left) + $channel > $edge(right) - $used(right) - $channel} {
  error "macro_place: the macro columns leave no room in the middle of the core"
}

puts "macro_place: [dict size $groups] memories in $columns columns, channel $channel um"
