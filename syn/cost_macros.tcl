# =============================================================================
# cost_macros.tcl  Pixel-buffer register files of the cost channel
# =============================================================================

# Each column holds one word bank of the pixel buffer, its eight row banks
# stacked from the bottom, so the seven rows of a census window lie beside
# the same channel. Every column has its pin edge on the left and a channel
# of its own, and no two pin edges face each other across a channel.

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]

set min_channel 15.0

proc to_um {value} {
  return [expr {double($value) / $::dbu}]
}

# -----------------------------------------------------------------------------
# Word banks
# -----------------------------------------------------------------------------

set pattern {g_row_bank\\?\[([0-9]+)\\?\]\.g_(left|right)\\?\[([0-9]+)\\?\]\..*g_bank\\?\[([0-9]+)\\?\]\.g_slice\\?\[([0-9]+)\\?\]}
set columns [dict create]
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {![regexp $pattern $name -> row side word bank slice]} {
    error "cost_macros: $name is no pixel-buffer macro"
  }
  dict lappend columns [list $side $word $bank $slice] [list $row $inst]
}

set column_count [dict size $columns]
set per_column   0
dict for {key stack} $columns {
  set per_column [expr {max($per_column, [llength $stack])}]
}

# -----------------------------------------------------------------------------
# Geometry
# -----------------------------------------------------------------------------

set master      [[lindex [lindex [dict get $columns [lindex [dict keys $columns] 0]] 0] 1] getMaster]
set width       [to_um [$master getWidth]]
set height      [to_um [$master getHeight]]
set core_x      [to_um [$core xMin]]
set core_y      [to_um [$core yMin]]
set core_width  [to_um [$core dx]]
set core_height [to_um [$core dy]]

set channel [expr {($core_width - $column_count * $width) / ($column_count + 1)}]
set gap     [expr {($core_height - $per_column * $height) / $per_column}]
if {$channel < $min_channel || $gap < 0} {
  error [format "cost_macros: %d columns of %d leave %.1f um channels and %.1f um gaps" \
    $column_count $per_column $channel $gap]
}

# -----------------------------------------------------------------------------
# Columns
# -----------------------------------------------------------------------------

set index 0
foreach key [lsort [dict keys $columns]] {
  set x [expr {$core_x + $channel + $index * ($width + $channel)}]
  set y [expr {$core_y + $gap / 2}]
  foreach entry [lsort -integer -index 0 [dict get $columns $key]] {
    set inst [lindex $entry 1]
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
    $inst setPlacementStatus FIRM
    set y [expr {$y + $height + $gap}]
  }
  incr index
}

puts [format "cost_macros: %d columns of %d macros, %.2f um channels, %.2f um row gaps" \
  $column_count $per_column $channel $gap]
