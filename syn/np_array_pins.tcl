# =============================================================================
# np_array_pins.tcl  Ports of the store beside its core
# =============================================================================

# Beside a single column the ports lie on the west edge, in a band at the
# middle height of the column, with the clock port in the middle of the band.
# A folded column has groups on both long edges, and every group lies less
# than a millimetre from the middle of the strip, so there the ports are pins
# on M7 over the strip, in two bands above and below the core's register
# files, and the clock pin stands between them. The grid of pins keeps clear
# of the M7 supply straps (np_array_pdn.tcl).

source [file join [file dirname [info script]] np_array_geometry.tcl]

set pin_band    0.8
set band_limit  800.0

set area_layer  M7
set area_step_x 1.28
set area_step_y 2.16
set area_margin 10.0
set area_inner  100.0
set area_outer  160.0
set strap_start 2.0
set strap_pitch 10.8
set strap_clear 1.2

set block [ord::get_db_block]
set die   [$block getDieArea]
set core  [$block getCoreArea]

set names {}
foreach bterm [$block getBTerms] {
  set name [$bterm getName]
  if {$name ne "clk" && [$bterm getSigType] ni {POWER GROUND}} {
    lappend names $name
  }
}
set names [lsort -dictionary $names]

set group_count 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] eq "dgv_np_group"} {
    incr group_count
  }
}
lassign [np_group_places $group_count] places strip group_width group_height group_pitch
lassign $strip strip_left strip_bottom strip_right strip_top

set column_low  1e9
set column_high -1e9
dict for {group place} $places {
  set column_low  [expr {min($column_low, [lindex $place 1])}]
  set column_high [expr {max($column_high, [lindex $place 1] + $group_height)}]
}
set middle [expr {($column_low + $column_high) / 2}]

if {$group_count <= 2} {

  # ---------------------------------------------------------------------------
  # West edge
  # ---------------------------------------------------------------------------

  set die_height [np_to_um [$die dy]]
  set band       [expr {min($pin_band * $die_height, $band_limit)}]
  set band_low   [expr {$middle - $band / 2}]
  set band_high  [expr {$middle + $band / 2}]

  place_pin -pin_name clk -layer M4 -force_to_die_boundary -location [list [np_to_um [$die xMin]] $middle]
  set_io_pin_constraint -pin_names $names -region [format "left:%.2f-%.2f" $band_low $band_high]

  puts [format "np_array_pins: %d ports on the west edge from %.1f to %.1f um" \
    [llength $names] $band_low $band_high]

} else {

  # ---------------------------------------------------------------------------
  # Pins over the strip
  # ---------------------------------------------------------------------------

  set core_x  [np_to_um [$core xMin]]
  set track   [[ord::get_db_block] findTrackGrid [[ord::get_db_tech] findLayer $area_layer]]
  set origin  [np_to_um [lindex [$track getGridX] 0]]
  set spacing [expr {[np_to_um [lindex [$track getGridX] 1]] - $origin}]

  set columns {}
  set first [expr {ceil(($strip_left + $area_margin - $origin) / $spacing) * $spacing + $origin}]
  for {set x $first} {$x <= $strip_right - $area_margin} {set x [expr {$x + $area_step_x}]} {
    set phase [expr {fmod($x - $core_x - $strap_start + $strap_clear, $strap_pitch)}]
    if {$phase < 0} {
      set phase [expr {$phase + $strap_pitch}]
    }
    if {$phase > 2 * $strap_clear + 0.672} {
      lappend columns $x
    }
  }

  set places {}
  foreach {low high} [list [expr {$middle + $area_inner}] [expr {$middle + $area_outer}] \
                           [expr {$middle - $area_outer}] [expr {$middle - $area_inner}]] {
    for {set y $low} {$y <= $high} {set y [expr {$y + $area_step_y}]} {
      foreach x $columns {
        lappend places [list $x $y]
      }
    }
  }
  if {[llength $places] < [llength $names]} {
    error "np_array_pins: [llength $places] places for [llength $names] pins"
  }

  place_pin -pin_name clk -layer $area_layer \
    -location [list [lindex $columns [expr {[llength $columns] / 2}]] [expr {$middle + $area_inner / 2}]]
  set index 0
  foreach name $names {
    place_pin -pin_name $name -layer $area_layer -location [lindex $places $index]
    incr index
  }

  puts [format "np_array_pins: %d pins on %s over the strip, %.1f to %.1f um from the middle" \
    [llength $names] $area_layer $area_inner $area_outer]
}
