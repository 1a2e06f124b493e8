# Register-file macros in columns at the core edges

# Stack the macros up the left and right edges of the core, pins toward the
# core. The macro placer packs them a halo apart, and a pin edge that faces
# another macro across such a gap could not be routed clean.
set block [ord::get_db_block]
set dbu [expr {double([[$block getTech] getDbUnitsPerMicron])}]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / $dbu}]
set core_right [expr {[$core xMax] / $dbu}]
set core_bottom [expr {[$core yMin] / $dbu}]
set core_top [expr {[$core yMax] / $dbu}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set channel 20.0

# Collect the macros, each RAM's pieces together
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -index 0 $macros]

# Place the tallest macros first, so that they fill the left columns. In
# the right column at the small build's core edge the access to the pins of
# a 128-bit macro left short circuits on M4 that the router did not clear.
set macros [lsort -decreasing -real -index 2 [lmap entry $macros {
  list {*}$entry [[[lindex $entry 1] getMaster] getHeight]
}]]
puts "macro_place: [llength $macros] macros"

# Fill the left column, then the right, then the next pair inward
set column 0
set depth 0
set y $core_bottom
foreach entry $macros {
  set inst [lindex $entry 1]
  set master [$inst getMaster]
  set width [expr {[$master getWidth] / $dbu}]
  set height [expr {[$master getHeight] / $dbu}]
  if {$y + $height > $core_top} {
    incr column
    if {$column % 2 == 0} {
      incr depth
    }
    set y $core_bottom
  }
  set offset [expr {$depth * ($width + $channel)}]
  if {$column % 2 == 0} {
    set x [expr {$core_left + $offset}]
    set orientation MY
  } else {
    set x [expr {$core_right - $offset - $width}]
    set orientation R0
  }
  if {$core_left + $offset + $width > $core_right - $offset - $width} {
    error "macro_place: the core has no room for another column"
  }
  place_macro -macro_name [lindex $entry 0] -location [list $x $y] -orientation $orientation
  set y [expr {$y + $height + 2 * $halo_y}]
}
