# =============================================================================
# np_array_macros.tcl  Register files and PEs of the store and array
# =============================================================================

# Each stripe holds eight lanes: their PEs in one column, lane 0 at the
# bottom, and the message, cost and vertical import banks of those rows in
# four columns to the right, ordered by row pair so that a pair's banks sit
# level with its PEs. Bank columns stand back to back, so every pin edge
# faces a channel. The banks that serve every row fill a group of columns
# without PEs in the middle of the core.

set lanes_per_stripe 8
set channel          19.0
set pe_gap           4.0

# The alignment moves each bank column by up to half a track, so columns that
# stand back to back keep a gap in which they cannot meet
set column_gap       1.0

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]

proc to_um {value} {
  return [expr {double($value) / $::dbu}]
}

# -----------------------------------------------------------------------------
# PEs and banks by lane
# -----------------------------------------------------------------------------

set pes    [dict create]
set banks  [dict create]
set shared {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set name [$inst getName]
  if {[$master getName] eq "dgv_pe"} {
    if {![regexp {g_lane\\?\[([0-9]+)\\?\]} $name -> lane]} {
      error "np_array_macros: no lane in $name"
    }
    dict set pes $lane $inst
  } elseif {[regexp {u_msgmem\.g_bank\\?\[([0-9]+)\\?\]} $name -> bank]} {
    dict lappend banks [expr {$bank / 4}] $inst
  } elseif {[regexp {g_group\\?\[([0-9]+)\\?\]\.u_group\.u_cost\.g_ram\\?\[([0-9]+)\\?\]} $name -> group pair]} {
    dict lappend banks [expr {4 * $group + $pair}] $inst
  } elseif {[regexp {g_group\\?\[([0-9]+)\\?\]\.u_group\.u_records\.g_pair\\?\[([0-9]+)\\?\]} $name -> group pair]} {
    dict lappend banks [expr {4 * $group + $pair}] $inst
  } else {
    lappend shared $inst
  }
}

set lane_count [dict size $pes]
set stripes    [expr {$lane_count / $lanes_per_stripe}]
if {$lane_count == 0 || $lane_count % $lanes_per_stripe != 0} {
  error "np_array_macros: $lane_count PEs, expected a multiple of $lanes_per_stripe"
}
if {[dict size $banks] != $lane_count / 2} {
  error "np_array_macros: banks for [dict size $banks] row pairs, expected [expr {$lane_count / 2}]"
}

# -----------------------------------------------------------------------------
# Geometry
# -----------------------------------------------------------------------------

set pe_master   [[dict get $pes 0] getMaster]
set pe_width    [to_um [$pe_master getWidth]]
set pe_height   [to_um [$pe_master getHeight]]
set bank_master [[lindex [dict get $banks 0] 0] getMaster]
set bank_width  [to_um [$bank_master getWidth]]
set core_x      [to_um [$core xMin]]
set core_y      [to_um [$core yMin]]
set core_height [to_um [$core dy]]

set stripe_width [expr {$pe_width + 4 * $bank_width + 3 * $channel + 2 * $column_gap}]
set shared_width [expr {4 * $bank_width + 2 * $channel + 2 * $column_gap}]
set needed_width [expr {$stripes * $stripe_width + $shared_width}]
set needed_height [expr {$lanes_per_stripe * ($pe_height + $pe_gap)}]
if {$needed_width > [to_um [$core dx]] || $needed_height > $core_height} {
  error [format "np_array_macros: the core is too small, %.1f x %.1f um needed" $needed_width $needed_height]
}

# Bank column offsets from the left edge of their group and the orientation
# that turns the pin edge towards the nearest channel
proc bank_columns {left} {
  set width [expr {$::bank_width + $::column_gap}]
  set right [expr {$left + $width + $::bank_width + $::channel}]
  return [list \
    [list $left R0] \
    [list [expr {$left + $width}] MY] \
    [list $right R0] \
    [list [expr {$right + $width}] MY]]
}

proc place_fixed {inst x y orientation} {
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
  $inst setPlacementStatus FIRM
}

# Stacks macros from the bottom of each column in turn, spreading the spare
# height of a column as equal gaps
proc fill_columns {insts columns} {
  set column_count [llength $columns]
  set per_column   [expr {([llength $insts] + $column_count - 1) / $column_count}]
  for {set column 0} {$column < $column_count} {incr column} {
    lassign [lindex $columns $column] x orientation
    set stack [lrange $insts [expr {$column * $per_column}] [expr {($column + 1) * $per_column - 1}]]
    if {[llength $stack] == 0} {
      continue
    }
    set used 0.0
    foreach inst $stack {
      set used [expr {$used + [to_um [[$inst getMaster] getHeight]]}]
    }
    if {$used > $::core_height} {
      error [format "np_array_macros: column of %.1f um in a core of %.1f um" $used $::core_height]
    }
    set gap [expr {($::core_height - $used) / [llength $stack]}]
    set y   [expr {$::core_y + $gap / 2}]
    foreach inst $stack {
      place_fixed $inst $x $y $orientation
      set y [expr {$y + [to_um [[$inst getMaster] getHeight]] + $gap}]
    }
  }
}

# -----------------------------------------------------------------------------
# Stripes
# -----------------------------------------------------------------------------

set middle [expr {$stripes / 2}]
for {set stripe 0} {$stripe < $stripes} {incr stripe} {
  set left [expr {$core_x + $stripe * $stripe_width}]
  if {$stripe >= $middle} {
    set left [expr {$left + $shared_width}]
  }

  # PEs mirrored, so the edge that carries most of their pins faces the banks
  for {set slot 0} {$slot < $lanes_per_stripe} {incr slot} {
    set lane [expr {$stripe * $lanes_per_stripe + $slot}]
    set y    [expr {$core_y + $pe_gap / 2 + $slot * ($pe_height + $pe_gap)}]
    place_fixed [dict get $pes $lane] $left $y MY
  }

  # Dealt out over the four columns in row order, so each row pair spans all
  # of them at the height of its PEs
  set dealt [dict create 0 {} 1 {} 2 {} 3 {}]
  set index 0
  for {set pair 0} {$pair < $lanes_per_stripe / 2} {incr pair} {
    foreach inst [lsort [dict get $banks [expr {$stripe * $lanes_per_stripe / 2 + $pair}]]] {
      dict lappend dealt [expr {$index % 4}] $inst
      incr index
    }
  }
  set column 0
  foreach offset [bank_columns [expr {$left + $pe_width + $channel}]] {
    fill_columns [dict get $dealt $column] [list $offset]
    incr column
  }
}

# -----------------------------------------------------------------------------
# Shared banks
# -----------------------------------------------------------------------------

set shared_left [expr {$core_x + $middle * $stripe_width}]
set by_height   [lsort -decreasing -integer -index 0 [lmap inst $shared {
  list [[$inst getMaster] getHeight] $inst
}]]
fill_columns [lmap entry $by_height {lindex $entry 1}] [bank_columns $shared_left]

puts [format "np_array_macros: %d PEs in %d stripes of %.2f um, %d row-pair banks, %d shared banks" \
  $lane_count $stripes $stripe_width [llength [concat {*}[dict values $banks]]] [llength $shared]]
