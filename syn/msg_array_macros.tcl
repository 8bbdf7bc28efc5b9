# =============================================================================
# msg_array_macros.tcl  PE grid of the message array
# =============================================================================

# Lane n sits in column n % 8 and row n / 8, counted from the lower left, and
# the spare width and height of the core are shared out as equal channels

set columns 8
set rows    8

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]

# -----------------------------------------------------------------------------
# PEs by lane
# -----------------------------------------------------------------------------

set lanes [dict create]
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] ne "dgv_pe"} {
    continue
  }
  if {![regexp {g_lane\\?\[([0-9]+)\\?\]} [$inst getName] -> lane]} {
    error "msg_array_macros: no lane in [$inst getName]"
  }
  dict set lanes $lane $inst
}
if {[dict size $lanes] != $columns * $rows} {
  error "msg_array_macros: [dict size $lanes] PEs, expected [expr {$columns * $rows}]"
}

# -----------------------------------------------------------------------------
# Grid
# -----------------------------------------------------------------------------

set master [[dict get $lanes 0] getMaster]
set width  [$master getWidth]
set height [$master getHeight]
set gap_x  [expr {([$core dx] - $columns * $width) / $columns}]
set gap_y  [expr {([$core dy] - $rows * $height) / $rows}]
if {$gap_x < 0 || $gap_y < 0} {
  error "msg_array_macros: the core is too small for $columns x $rows PEs"
}

# The router leaves the pins of a block unreachable unless they fall on its
# own tracks, so place_macro moves each corner onto the track grid
dict for {lane inst} $lanes {
  set column [expr {$lane % $columns}]
  set row    [expr {$lane / $columns}]
  set x [expr {[$core xMin] + $gap_x / 2 + $column * ($width + $gap_x)}]
  set y [expr {[$core yMin] + $gap_y / 2 + $row * ($height + $gap_y)}]
  place_macro -macro_name [$inst getName] -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]] \
    -orientation R0
  $inst setPlacementStatus FIRM
}

puts [format "msg_array_macros: %d PEs of %.2f x %.2f um, channels %.2f x %.2f um" \
  [dict size $lanes] [expr {double($width) / $dbu}] [expr {double($height) / $dbu}] \
  [expr {double($gap_x) / $dbu}] [expr {double($gap_y) / $dbu}]]
