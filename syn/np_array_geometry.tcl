# =============================================================================
# np_array_geometry.tcl  Group columns of the store, shared by its scripts
# =============================================================================

# Two groups stand in one column at the east edge of the core, group 0 at the
# top, with the core's strip to their west. More groups fold into two
# half-columns with the strip between them: groups 0 onwards down the west
# column, mirrored so that their chain pins face east, and the rest up the
# east column, flipped so that group Groups/2 stands at the bottom beside the
# last group of the west column. Within a column a group stands 460.8 um above
# the next, so north and south pins meet across a gap of 2.2 um. The two
# bottom groups are joined under the strip through a channel of rows.

set ::np_track_step    2.88
set ::np_link_channel  20.0

# Offsets that put the pins of a mirrored or flipped group back on the
# unit's M5 and M4 tracks (pitch 48 nm, offset 12 nm)
set ::np_pin_pitch     0.048
set ::np_pin_offset    0.012

proc np_to_um {value} {
  return [expr {double($value) / [[ord::get_db_block] getDbUnitsPerMicron]}]
}

proc np_on_step {value} {
  return [expr {ceil($value / $::np_track_step - 1e-9) * $::np_track_step}]
}

# Shift in [0, pitch) that moves a mirrored pin back onto a track
proc np_mirror_shift {extent} {
  set mirrored [expr {$extent - $::np_pin_offset}]
  set shift    [expr {fmod($::np_pin_offset - $mirrored, $::np_pin_pitch)}]
  if {$shift < 0} {
    set shift [expr {$shift + $::np_pin_pitch}]
  }
  return $shift
}

# Places of the groups as a dict: group -> {x y orientation}, and the strip
# of the core as {left bottom right top}
proc np_group_places {group_count} {
  set master [[ord::get_db] findMaster dgv_np_group]
  if {$master eq "NULL"} {
    error "np_array_geometry: no dgv_np_group abstract loaded"
  }
  set width  [np_to_um [$master getWidth]]
  set height [np_to_um [$master getHeight]]
  set pitch  [np_on_step $height]
  set core   [[ord::get_db_block] getCoreArea]
  set left   [np_to_um [$core xMin]]
  set bottom [np_to_um [$core yMin]]
  set right  [np_to_um [$core xMax]]
  set top    [np_to_um [$core yMax]]
  set east_x [expr {floor(($right - $width) / $::np_track_step) * $::np_track_step}]
  set places [dict create]

  if {$group_count <= 2} {
    set column_height [expr {($group_count - 1) * $pitch + $height}]
    set column_y [np_on_step [expr {$bottom + ($top - $bottom - $column_height) / 2}]]
    for {set group 0} {$group < $group_count} {incr group} {
      dict set places $group [list $east_x [expr {$column_y + ($group_count - 1 - $group) * $pitch}] R0]
    }
    set strip [list $left $bottom $east_x $top]
  } else {
    set half     [expr {$group_count / 2}]
    set west_x   [expr {[np_on_step $left] + [np_mirror_shift $width]}]
    set column_y [np_on_step [expr {$bottom + $::np_link_channel}]]
    set flipped_y [expr {$column_y + [np_mirror_shift $height]}]
    for {set index 0} {$index < $half} {incr index} {
      dict set places $index [list $west_x [expr {$column_y + ($half - 1 - $index) * $pitch}] MY]
      dict set places [expr {$half + $index}] [list $east_x [expr {$flipped_y + $index * $pitch}] MX]
    }
    set strip [list [expr {$west_x + $width}] $bottom $east_x $top]
  }
  return [list $places $strip $width $height $pitch]
}
