# TAG BANK COLUMNS
# The tag macros have all their pins on one edge. Packed at the minimum halo
# they face each other across a channel too narrow for the pins, so they are
# placed here in staggered columns at the right edge with the pin edge towards
# the core. The macro placer then places the rest around them.
# EDGE_MACRO_PATTERNS names the macros that go into the columns (the tag banks
# by default) and EDGE_MACRO_COLUMNS their number (2 by default).
proc env_setting {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}
set edge_patterns [env_setting EDGE_MACRO_PATTERNS {*u_tag_ram*}]
set column_count [env_setting EDGE_MACRO_COLUMNS 2]

set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set core [$block getCoreArea]
set core_left [ord::dbu_to_microns [$core xMin]]
set core_right [ord::dbu_to_microns [$core xMax]]
set core_bottom [ord::dbu_to_microns [$core yMin]]
set core_top [ord::dbu_to_microns [$core yMax]]

set tag_entries {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  foreach pattern $edge_patterns {
    if {[string match $pattern [$inst getName]]} {
      lappend tag_entries [list [$inst getName] $inst]
      break
    }
  }
}
set tag_macros {}
foreach entry [lsort -dictionary -index 0 $tag_entries] {
  lappend tag_macros [lindex $entry 1]
}

# PIN EDGE POSITION
# The pins are 0.024 um squares in M4 at the macro's left edge, and the M4 ends
# of the VSS and VDD straps stop 0.024 um to their right. Each pin edge is put
# at the 0.024 um phase of the M5 tracks (0.048 um), so that a track 0.012 um
# outside the edge takes a via whose M4 end stays inside the pin. The edge also
# goes to the middle between two of the grid's M5 strap pairs (0.312 um wide,
# every 5.4 um from 0.3 um past the core edge), which keeps the M5 tracks beside
# the pins free.
proc pin_edge_x {x core_left} {
  set strap_origin [expr {$core_left + 0.300}]
  set strap_pitch 5.4
  set strap_pair 0.312
  set track_pitch 0.048
  set pin_phase 0.024
  set middle [expr {$strap_pair + ($strap_pitch - $strap_pair) / 2.0}]
  set period [expr {round(($x - $strap_origin - $middle) / $strap_pitch)}]
  set x [expr {$strap_origin + $period * $strap_pitch + $middle}]
  return [expr {floor(($x - $pin_phase) / $track_pitch + 0.5) * $track_pitch + $pin_phase}]
}

# M5 BLOCKAGE OVER THE PIN STRIP
# A via on a track just inside the macro lands its M4 end on a strap, which is
# a short to VSS or VDD, or within spacing of the pin's end. M5 is therefore
# blocked over the strip between the pins and the macro's M4 obstruction, so
# that every pin is reached by M4 or by a via just outside the edge.
proc block_pin_strip {block tech inst} {
  set layer [$tech findLayer M5]
  set box [$inst getBBox]
  set left [expr {[$box xMin] + [ord::microns_to_dbu 0.026]}]
  set right [expr {[$box xMin] + [ord::microns_to_dbu 0.098]}]
  odb::dbObstruction_create $block $layer $left [$box yMin] $right [$box yMax]
}

set count [llength $tag_macros]
if {$count > 0} {
  set column_gap 48.0
  set edge_gap 4.0
  set rows [expr {($count + $column_count - 1) / $column_count}]
  set master [[lindex $tag_macros 0] getMaster]
  set width [ord::dbu_to_microns [$master getWidth]]
  set height [ord::dbu_to_microns [$master getHeight]]
  set pitch [expr {($core_top - $core_bottom - $height) / $rows}]

  set column_x {}
  for {set column 0} {$column < $column_count} {incr column} {
    set x [expr {$core_right - $edge_gap - $width - $column * ($column_gap + $width)}]
    lappend column_x [pin_edge_x $x $core_left]
  }

  set index 0
  foreach inst $tag_macros {
    set column [expr {$index % $column_count}]
    set row [expr {$index / $column_count}]
    set x [lindex $column_x $column]
    set y [expr {$core_bottom + $row * $pitch + ($column % 2) * $pitch / 2.0}]
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
    $inst setPlacementStatus FIRM
    block_pin_strip $block $tech $inst
    incr index
  }
}
