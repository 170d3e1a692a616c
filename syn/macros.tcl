set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

# MACRO FENCE
# The macro placer pushes macros towards the core edge, where each one takes the pin slots in front
# of it. A unit that needs its whole perimeter for pins has its macros fenced SGN_MACRO_INSET inside
# the core on every side, beyond the reach at which syn/pins.tcl counts an edge as shadowed.
if {[info exists ::env(SGN_MACRO_INSET)]} {
  set inset $::env(SGN_MACRO_INSET)
  set ::env(RTLMP_FENCE_LX) [expr {double([$core xMin]) / $dbu + $inset}]
  set ::env(RTLMP_FENCE_LY) [expr {double([$core yMin]) / $dbu + $inset}]
  set ::env(RTLMP_FENCE_UX) [expr {double([$core xMax]) / $dbu - $inset}]
  set ::env(RTLMP_FENCE_UY) [expr {double([$core yMax]) / $dbu - $inset}]
  puts [format "macros: fenced to %.1f %.1f %.1f %.1f" $::env(RTLMP_FENCE_LX) $::env(RTLMP_FENCE_LY) \
    $::env(RTLMP_FENCE_UX) $::env(RTLMP_FENCE_UY)]
}

# MACRO COLUMNS
# A unit whose area is mostly RAM has its macros stacked in columns from the left edge of the core,
# and the macro placer is left nothing to place. Every platform macro has its pins on one side, so
# the columns stand back to back in pairs, mirrored, and a channel of SGN_MACRO_CHANNEL separates
# the pin sides of neighbouring pairs. The cells fill the channels and the part of the core right of
# the last column. Each column holds one master, and macros are stacked by name, so the words of one
# RAM sit together.
if {[info exists ::env(SGN_MACRO_CHANNEL)]} {
  set channel $::env(SGN_MACRO_CHANNEL)

  # Origins sit on the placement sites and on the M4 tracks that carry the macro pins, and macros are
  # stacked on a pitch of both in height.
  set site [[lindex [$block getRows] 0] getSite]
  set site_width [expr {double([$site getWidth]) / $dbu}]
  set row_height [expr {double([$site getHeight]) / $dbu}]
  set x_grid [expr {4 * $site_width}]
  set y_grid [expr {8 * $row_height}]

  set macros {}
  foreach inst [$block getInsts] {
    if {[[$inst getMaster] getType] eq "BLOCK"} {
      lappend macros [list [[$inst getMaster] getName] [$inst getName] $inst]
    }
  }
  set macros [lsort -dictionary -index 1 $macros]
  set macros [lsort -index 0 $macros]

  set x_low [expr {double([$core xMin]) / $dbu}]
  set y_low [expr {double([$core yMin]) / $dbu}]
  set x_high [expr {double([$core xMax]) / $dbu}]
  set y_high [expr {double([$core yMax]) / $dbu}]
  proc snap_up {value base grid} {
    return [expr {$base + ceil(($value - $base) / $grid - 1e-6) * $grid}]
  }

  set column 0
  set x [snap_up [expr {$x_low + $channel}] $x_low $x_grid]
  set y $y_low
  set width 0.0
  set column_master ""
  foreach macro $macros {
    set inst [lindex $macro 2]
    set master [$inst getMaster]
    set macro_width [expr {double([$master getWidth]) / $dbu}]
    set macro_height [expr {double([$master getHeight]) / $dbu}]
    if {$y + $macro_height > $y_high || ($column_master ne "" && [$master getName] ne $column_master)} {
      set x [expr {$x + $width}]
      if {$column % 2 == 1} {
        set x [expr {$x + $channel}]
      }
      set x [snap_up $x $x_low $x_grid]
      set y $y_low
      set width 0.0
      incr column
    }
    if {$y + $macro_height > $y_high} {
      error "macros: [$inst getName] is taller than the core"
    }
    set width $macro_width
    set column_master [$master getName]
    $inst setOrient [expr {$column % 2 == 0 ? "R0" : "MY"}]
    $inst setLocation [expr {round($x * $dbu)}] [expr {round($y * $dbu)}]
    $inst setPlacementStatus FIRM
    set y [snap_up [expr {$y + $macro_height}] $y_low $y_grid]
  }
  set x [expr {$x + $width + $channel}]
  if {$x > $x_high - 2 * $channel} {
    error [format "macros: %d columns reach %.1f um of a core %.1f um wide" [expr {$column + 1}] \
      [expr {$x - $x_low}] [expr {$x_high - $x_low}]]
  }
  puts [format "macros: %d macros in %d columns, %.1f um of %.1f um wide" [llength $macros] \
    [expr {$column + 1}] [expr {$x - $x_low}] [expr {$x_high - $x_low}]]
}
