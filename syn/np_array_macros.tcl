# =============================================================================
# np_array_macros.tcl  Lane groups and core register files of the store
# =============================================================================

# The groups stand in the columns of np_array_geometry.tcl. The core's
# register files stand in back-to-back column pairs in the strip between or
# beside them, at the middle height of the column, so that every pin edge
# faces a channel.

source [file join [file dirname [info script]] np_array_geometry.tcl]

set channel    19.0
set column_gap 1.0

set block [ord::get_db_block]

proc to_um {value} {
  return [np_to_um $value]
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
# Columns of groups
# -----------------------------------------------------------------------------

lassign [np_group_places $group_count] places strip group_width group_height group_pitch
lassign $strip strip_left strip_bottom strip_right strip_top
if {$strip_right - $strip_left < 2 * $channel} {
  error [format "np_array_macros: strip of %.2f um between the groups" [expr {$strip_right - $strip_left}]]
}

set column_low  1e9
set column_high -1e9
dict for {group place} $places {
  lassign $place x y orientation
  if {$y < $strip_bottom || $y + $group_height > $strip_top} {
    error [format "np_array_macros: group %d at y %.2f leaves the core" $group $y]
  }
  place_fixed [dict get $groups $group] $x $y $orientation -exact
  set column_low  [expr {min($column_low, $y)}]
  set column_high [expr {max($column_high, $y + $group_height)}]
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
# pin edges towards the channels on either side. The block is centred in the
# strip, which leaves the chain pins of the groups room on both sides.
set block_width [expr {4 * $widest + 2 * $column_gap + $channel}]
set left        [expr {($strip_left + $strip_right - $block_width) / 2}]
set right   [expr {$left + $widest + $column_gap + $widest + $channel}]
set columns [list \
  [list $left R0] \
  [list [expr {$left + $widest + $column_gap}] MY] \
  [list $right R0] \
  [list [expr {$right + $widest + $column_gap}] MY]]

set stack_gap 2.0
set middle    [expr {($column_low + $column_high) / 2}]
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
if {$ram_count > 0 && ($left < $strip_left + $channel || $ram_right > $strip_right)} {
  error [format "np_array_macros: register files reach %.2f um, the strip ends at %.2f um" \
    $ram_right $strip_right]
}

puts [format "np_array_macros: %d groups of %.2f x %.2f um, pitch %.2f um, strip %.2f to %.2f um, %d register files" \
  $group_count $group_width $group_height $group_pitch $strip_left $strip_right $ram_count]
