# =============================================================================
# np_array_macros.tcl  Lane groups and core register files of the store
# =============================================================================

# The lane groups stand in one column at the east edge of the core, group 0 at
# the top, each on the group below it, so that south_out of one group meets
# north_in of the next. Their chain pins face the strip to the west, which
# holds the core's logic, its chains and its register files. The register
# files stand in back-to-back column pairs at the middle height of the column,
# so that every pin edge faces a channel.

set channel    19.0
set column_gap 1.0

# Group origins sit on a common multiple of every routing pitch, so the pins
# of each group lie on the tracks of the unit
set track_step 2.88

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]

proc to_um {value} {
  return [expr {double($value) / $::dbu}]
}

proc on_step {value} {
  return [expr {ceil($value / $::track_step - 1e-9) * $::track_step}]
}

proc place_fixed {inst x y orientation args} {
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation {*}$args
  $inst setPlacementStatus FIRM
}

# -----------------------------------------------------------------------------
# Groups and register files
# -----------------------------------------------------------------------------

set groups [dict create]
set rams   {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set name [$inst getName]
  if {[$master getName] eq "dgv_np_group"} {
    if {![regexp {g_group\\?\[([0-9]+)\\?\]} $name -> group]} {
      error "np_array_macros: no group index in $name"
    }
    dict set groups $group $inst
  } else {
    lappend rams $inst
  }
}

set group_count [dict size $groups]
if {$group_count == 0} {
  error "np_array_macros: no dgv_np_group block"
}
for {set group 0} {$group < $group_count} {incr group} {
  if {![dict exists $groups $group]} {
    error "np_array_macros: group $group missing"
  }
}

# -----------------------------------------------------------------------------
# Column of groups
# -----------------------------------------------------------------------------

set group_master [[dict get $groups 0] getMaster]
set group_width  [to_um [$group_master getWidth]]
set group_height [to_um [$group_master getHeight]]
set group_pitch  [on_step $group_height]
set core_x       [to_um [$core xMin]]
set core_y       [to_um [$core yMin]]
set core_right   [to_um [$core xMax]]
set core_height  [to_um [$core dy]]

set column_height [expr {($group_count - 1) * $group_pitch + $group_height}]
if {$column_height > $core_height} {
  error [format "np_array_macros: column of %.2f um in a core of %.2f um" $column_height $core_height]
}

set column_x [expr {floor(($core_right - $group_width) / $track_step) * $track_step}]
set column_y [on_step [expr {$core_y + ($core_height - $column_height) / 2}]]
for {set group 0} {$group < $group_count} {incr group} {
  set y [expr {$column_y + ($group_count - 1 - $group) * $group_pitch}]
  place_fixed [dict get $groups $group] $column_x $y R0 -exact
}

# -----------------------------------------------------------------------------
# Core register files
# -----------------------------------------------------------------------------

# Tallest first, dealt out over the columns so that each column holds about
# the same height
set by_height [lsort -decreasing -integer -index 0 [lmap inst $rams {
  list [[$inst getMaster] getHeight] $inst
}]]

set column_count 4
set stacks       [dict create 0 {} 1 {} 2 {} 3 {}]
set heights      [dict create 0 0.0 1 0.0 2 0.0 3 0.0]
set widest       0.0
foreach entry $by_height {
  set inst   [lindex $entry 1]
  set lowest 0
  for {set column 1} {$column < $column_count} {incr column} {
    if {[dict get $heights $column] < [dict get $heights $lowest]} {
      set lowest $column
    }
  }
  dict lappend stacks $lowest $inst
  dict set heights $lowest [expr {[dict get $heights $lowest] + [to_um [[$inst getMaster] getHeight]]}]
  set widest [expr {max($widest, [to_um [[$inst getMaster] getWidth]])}]
}

# Pins of R0 lie on the west edge, so each pair stands back to back with its
# pin edges towards the channels on either side
set left    [expr {$core_x + $channel}]
set right   [expr {$left + $widest + $column_gap + $widest + $channel}]
set columns [list \
  [list $left R0] \
  [list [expr {$left + $widest + $column_gap}] MY] \
  [list $right R0] \
  [list [expr {$right + $widest + $column_gap}] MY]]

set stack_gap 2.0
set middle    [expr {$column_y + $column_height / 2}]
set ram_count 0
for {set column 0} {$column < $column_count} {incr column} {
  lassign [lindex $columns $column] x orientation
  set stack [dict get $stacks $column]
  set used  [expr {[dict get $heights $column] + $stack_gap * max(0, [llength $stack] - 1)}]
  set y     [expr {$middle - $used / 2}]
  foreach inst $stack {
    set master [$inst getMaster]
    set ram_x  $x
    if {$orientation eq "MY"} {
      set ram_x [expr {$x + $widest - [to_um [$master getWidth]]}]
    }
    place_fixed $inst $ram_x $y $orientation
    set y [expr {$y + [to_um [$master getHeight]] + $stack_gap}]
    incr ram_count
  }
}

set ram_right [expr {$right + 2 * $widest + $column_gap + $channel}]
if {$ram_count > 0 && $ram_right > $column_x} {
  error [format "np_array_macros: register files reach %.2f um, the column starts at %.2f um" \
    $ram_right $column_x]
}

puts [format "np_array_macros: %d groups of %.2f x %.2f um at x %.2f, pitch %.2f um, %d register files" \
  $group_count $group_width $group_height $column_x $group_pitch $ram_count]
