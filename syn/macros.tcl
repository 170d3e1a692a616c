# MACRO FENCE
# The macro placer pushes macros towards the core edge, where each one takes the pin slots in front
# of it. A unit that needs its whole perimeter for pins has its macros fenced SGN_MACRO_INSET inside
# the core on every side, beyond the reach at which syn/pins.tcl counts an edge as shadowed.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set inset $::env(SGN_MACRO_INSET)

set ::env(RTLMP_FENCE_LX) [expr {double([$core xMin]) / $dbu + $inset}]
set ::env(RTLMP_FENCE_LY) [expr {double([$core yMin]) / $dbu + $inset}]
set ::env(RTLMP_FENCE_UX) [expr {double([$core xMax]) / $dbu - $inset}]
set ::env(RTLMP_FENCE_UY) [expr {double([$core yMax]) / $dbu - $inset}]
puts [format "macros: fenced to %.1f %.1f %.1f %.1f" $::env(RTLMP_FENCE_LX) $::env(RTLMP_FENCE_LY) \
  $::env(RTLMP_FENCE_UX) $::env(RTLMP_FENCE_UY)]
