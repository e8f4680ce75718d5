# Register-file columns of mms_frer

# Every signal pin of the register file sits on one vertical edge in M4, and
# about a third of them lie in line with the macro's own M4 power straps,
# 0.024 um inside that edge. A via dropped from M5 onto such a pin breaks the
# spacing to the strap, and the router left some 2,000 of these in place
# through every iteration, so every pin must be reached by M4 from outside
# the macro. We stand the macros in columns that face each other across the
# channel where their logic sits, and lay an M5 strip over each pin edge so
# that no via lands on a pin.

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / double($dbu)}]
set core_bottom [expr {[$core yMin] / double($dbu)}]
set core_right [expr {[$core xMax] / double($dbu)}]
set core_top [expr {[$core yMax] / double($dbu)}]
set core_width [expr {$core_right - $core_left}]
set core_height [expr {$core_top - $core_bottom}]

set macro_width 8.36
set macro_height 33.6
set m5 [$tech findLayer M5]

# Track grid (make_tracks of the platform): M4 rows at 0.012 + 0.048 k and
# M5 columns at 0.012 + 0.048 k. A macro origin on the 0.048 um pitch puts
# every pin on an M4 track. Across, the pin edge is set 0.012 um inside an
# M5 track, so the nearest via lies just outside the macro and the next one
# in lies under the strip.
proc snap {value phase} {
  return [expr {round(($value - $phase) / 0.048) * 0.048 + $phase}]
}

# M5 power stripes of the grid, 0.12 um wide every 5.4 um from 0.3 um (VSS)
# and 0.492 um (VDD) into the core; a strip keeps 0.1 um clear of them
proc clear_of_stripes {low high} {
  upvar 1 core_left left
  foreach centre {0.300 0.492} {
    set first [expr {int(floor(($low - $left - $centre) / 5.4)) - 1}]
    for {set k $first} {$k <= $first + 2} {incr k} {
      set stripe_low [expr {$left + $centre - 0.06 + 5.4 * $k}]
      set stripe_high [expr {$stripe_low + 0.12}]
      if {$stripe_high > $low - 0.1 && $stripe_low < $high + 0.1} {
        return 0
      }
    }
  }
  return 1
}

proc tile_macros {pattern} {
  set found {}
  foreach inst [[ord::get_db_block] getInsts] {
    if {[[$inst getMaster] isBlock] && [string match $pattern [$inst getName]]} {
      lappend found [$inst getName]
    }
  }
  return [lsort -dictionary $found]
}

proc strip {low high bottom top} {
  upvar 1 block block m5 layer dbu dbu
  odb::dbObstruction_create $block $layer [expr {round($low * $dbu)}] [expr {round($bottom * $dbu)}] \
    [expr {round($high * $dbu)}] [expr {round($top * $dbu)}]
}

# One column of macros 0.96 um apart, inside the halo so that no sliver of row
# is left between them, centred in the core. Pins face left (R0) or right
# (MY). The column moves in whole M5 pitches, away from its back, until its
# strip is clear of the power stripes.
proc place_column {names left facing} {
  upvar 1 core_bottom bottom core_height height macro_height macro_h macro_width macro_w
  set gap 0.96
  set count [llength $names]
  set column_h [expr {$count * $macro_h + ($count - 1) * $gap}]
  set y [expr {$bottom + 0.5 * ($height - $column_h)}]
  if {$facing eq "left"} {
    set orientation R0
    set x [snap $left 0.024]
    while {![uplevel 1 [list clear_of_stripes [expr {$x + 0.030}] [expr {$x + 0.2}]]]} {
      set x [expr {$x - 0.048}]
    }
    set strip_low [expr {$x + 0.030}]
    set strip_high [expr {$x + 0.2}]
  } else {
    set orientation MY
    set x [expr {[snap [expr {$left + $macro_w}] 0.0] - $macro_w}]
    while {![uplevel 1 [list clear_of_stripes [expr {$x + $macro_w - 0.2}] [expr {$x + $macro_w - 0.030}]]]} {
      set x [expr {$x + 0.048}]
    }
    set strip_low [expr {$x + $macro_w - 0.2}]
    set strip_high [expr {$x + $macro_w - 0.030}]
  }
  set y [snap $y 0.0]
  uplevel 1 [list strip $strip_low $strip_high $y [expr {$y + $column_h}]]
  foreach name $names {
    place_macro -macro_name $name -location [list $x $y] -orientation $orientation -exact
    set y [expr {$y + $macro_h + $gap}]
  }
}

set port_a [tile_macros "u_in_a/*"]
set port_b [tile_macros "u_in_b/*"]
set send [tile_macros "u_gen/*"]
if {[llength $port_a] != 8 || [llength $port_b] != 8 || [llength $send] != 4} {
  error "mms_frer_macros: expected 8, 8 and 4 register files, found [llength $port_a], [llength $port_b] and [llength $send]"
}

# Port A's columns on the left, port B's on the right and the send buffer's
# in the middle, each pair facing its own channel. The outer columns stand on
# the core edge, so the block's pins are kept to the top and bottom edges
# (PLACE_PINS_ARGS).
set channel [expr {0.16 * $core_width}]
set middle [expr {$core_left + 0.5 * $core_width}]
place_column [lrange $port_a 0 3] [expr {$core_left + 0.1}] right
place_column [lrange $port_a 4 7] [expr {$core_left + 0.1 + $macro_width + $channel}] left
place_column [lrange $send 0 1] [expr {$middle - 0.5 * $channel - $macro_width}] right
place_column [lrange $send 2 3] [expr {$middle + 0.5 * $channel}] left
place_column [lrange $port_b 4 7] [expr {$core_right - 0.1 - 2 * $macro_width - $channel}] right
place_column [lrange $port_b 0 3] [expr {$core_right - 0.1 - $macro_width}] left

foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    $inst setPlacementStatus FIRM
  }
}
