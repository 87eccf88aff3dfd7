# TAG BANK COLUMNS
# The tag macros have all their pins on one edge. Packed at the minimum halo
# they face each other across a channel too narrow for the pins, so they are
# placed here in two staggered columns at the right edge with the pin edge
# towards the core. The macro placer then places the rest around them.
set block [ord::get_db_block]
set core [$block getCoreArea]
set core_right [ord::dbu_to_microns [$core xMax]]
set core_bottom [ord::dbu_to_microns [$core yMin]]
set core_top [ord::dbu_to_microns [$core yMax]]

set tag_entries {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock] && [string match "*u_tag_ram*" [$inst getName]]} {
    lappend tag_entries [list [$inst getName] $inst]
  }
}
set tag_macros {}
foreach entry [lsort -dictionary -index 0 $tag_entries] {
  lappend tag_macros [lindex $entry 1]
}

set count [llength $tag_macros]
if {$count > 0} {
  set column_gap 48.0
  set edge_gap 4.0

  # The pin edges are kept at fixed phases of the M5 tracks (0.048 um), 0.032
  # on the right column and 0.024 on the left. At some other phases the router
  # could not reach every pin from above.
  set track_pitch 0.048
  set pin_phase 0.032
  set rows [expr {($count + 1) / 2}]
  set master [[lindex $tag_macros 0] getMaster]
  set width [ord::dbu_to_microns [$master getWidth]]
  set height [ord::dbu_to_microns [$master getHeight]]
  set pitch [expr {($core_top - $core_bottom - $height) / $rows}]
  set right_x [expr {$core_right - $edge_gap - $width}]
  set right_x [expr {floor($right_x / $track_pitch) * $track_pitch + $pin_phase}]

  set index 0
  foreach inst $tag_macros {
    set column [expr {$index % 2}]
    set row [expr {$index / 2}]
    set x [expr {$right_x - $column * ($column_gap + $width)}]
    set y [expr {$core_bottom + $row * $pitch + $column * $pitch / 2.0}]
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
    $inst setPlacementStatus FIRM
    incr index
  }
}
