# =============================================================================
# macro_align.tcl  Register-file pin edges on the routing grid
# =============================================================================

# The register files have 24 nm pins on M4 along one edge, 24 nm from wide
# supply pins inside. A V4 via on such a pin has a 46 nm M4 cover, which stays
# inside the pin only when the via sits on the M5 track at the macro edge. On a
# track a few nm further in, the cover reaches towards the supply pins and the
# obstruction, and no later routing round repairs it. Each macro is therefore
# moved by less than half a track so that its pin edge lies on an M5 track and
# its pins on M4 tracks.

source [file join [file dirname [info script]] macro_edges.tcl]

# -----------------------------------------------------------------------------
# Track grids
# -----------------------------------------------------------------------------

proc align_grid {layer_name axis} {
  set layer [[ord::get_db_tech] findLayer $layer_name]
  set grid  [[ord::get_db_block] findTrackGrid $layer]
  if {$grid eq "NULL"} {
    error "macro_align: no track grid on $layer_name"
  }
  if {$axis eq "x"} {
    set lines [$grid getGridX]
  } else {
    set lines [$grid getGridY]
  }
  return [list [lindex $lines 0] [expr {[lindex $lines 1] - [lindex $lines 0]}]]
}

# Shift in (-pitch/2, pitch/2] that puts position on a track
proc align_shift {position origin pitch} {
  set shift [expr {($origin - $position) % $pitch}]
  if {$shift > $pitch / 2} {
    set shift [expr {$shift - $pitch}]
  }
  return $shift
}

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------

lassign [align_grid M5 x] via_origin via_pitch
lassign [align_grid M4 y] wire_origin wire_pitch

set aligned 0
foreach inst [macro_edge_insts] {
  set edge     [expr {abs([macro_edge_x $inst])}]
  set pin      [[$inst findITerm $::macro_edge_probe] getBBox]
  set centre_y [expr {([$pin yMin] + [$pin yMax]) / 2}]
  set shift_x  [align_shift $edge $via_origin $via_pitch]
  set shift_y  [align_shift $centre_y $wire_origin $wire_pitch]

  if {$shift_x != 0 || $shift_y != 0} {
    set status [$inst getPlacementStatus]
    lassign [$inst getLocation] x y
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$x + $shift_x}] [expr {$y + $shift_y}]
    $inst setPlacementStatus $status
  }

  puts [format "macro_align: %s %s moved by %d %d dbu" [$inst getName] [$inst getOrient] $shift_x $shift_y]
  incr aligned
}
puts "macro_align: $aligned register-file macros aligned"
