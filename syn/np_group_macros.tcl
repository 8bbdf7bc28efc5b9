# =============================================================================
# np_group_macros.tcl  Register files and PEs of a lane group
# =============================================================================

# The PEs stand in one column at the east edge, row 0 at the north, with
# their pins on the west edge facing the lane logic. The 14 register files
# of each row pair fill a band level with the pair's PEs, three high in five
# columns: cost RAM and record RAM to the west, message banks next to the
# PEs, the upper row's banks in the upper half of the band. The spare slot of
# the two middle bands holds the norm ring. Every column has its pin edge on
# the west with a channel of its own, so no two pin edges face each other.

set rows          8
set columns       5
set slots         3
set west_channel  20.0
set bank_channel  16.0
set pe_channel    20.0
set pe_gap        2.0

# place_macro moves a block onto the track grid, by up to half a track
set pe_snap       0.5

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]

proc to_um {value} {
  return [expr {double($value) / [[ord::get_db_block] getDbUnitsPerMicron]}]
}

proc place_fixed {inst x y} {
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
  $inst setPlacementStatus FIRM
}

# -----------------------------------------------------------------------------
# Macros by row pair
# -----------------------------------------------------------------------------

set pes   [dict create]
set pairs [dict create]
set ring  {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set name [$inst getName]
  if {[$master getName] eq "dgv_pe"} {
    if {![regexp {g_lane\\?\[([0-9]+)\\?\]} $name -> lane]} {
      error "np_group_macros: no lane in $name"
    }
    dict set pes $lane $inst
  } elseif {[regexp {u_cost\.g_ram\\?\[([0-9]+)\\?\].*g_slice\\?\[([0-9]+)\\?\]} $name -> pair slice]} {
    dict set pairs $pair cost $slice $inst
  } elseif {[regexp {u_records\.g_pair\\?\[([0-9]+)\\?\].*g_slice\\?\[([0-9]+)\\?\]} $name -> pair slice]} {
    dict set pairs $pair record $slice $inst
  } elseif {[regexp {u_msgmem\.g_bank\\?\[([0-9]+)\\?\]\.u_ram.*g_bank\\?\[([0-9]+)\\?\]} $name -> bank half]} {
    dict set pairs [expr {$bank / 4}] bank [expr {$bank % 4}] $half $inst
  } elseif {[regexp {u_norm\.u_ring\.} $name]} {
    lappend ring $inst
  } else {
    error "np_group_macros: $name has no place"
  }
}

if {[dict size $pes] != $rows} {
  error "np_group_macros: [dict size $pes] PEs, expected $rows"
}
if {[dict size $pairs] != $rows / 2 || [llength $ring] > 2} {
  error "np_group_macros: [dict size $pairs] row pairs and [llength $ring] ring macros"
}

# Slot order in a band, as {column slot} from the north, and the macros of a
# pair in that order
set order {
  {0 0} {0 1} {0 2} {1 0} {1 1} {1 2}
  {2 0} {3 0} {4 0} {2 1}
  {3 1}
  {4 1} {2 2} {3 2} {4 2}
}

proc pair_macros {pairs pair} {
  set macros {}
  foreach kind {cost record} {
    set slices [dict get $pairs $pair $kind]
    foreach slice [lsort -integer [dict keys $slices]] {
      lappend macros [dict get $slices $slice]
    }
  }
  if {[llength $macros] != 6} {
    error "np_group_macros: pair $pair has [llength $macros] cost and record macros"
  }
  for {set bank 0} {$bank < 4} {incr bank} {
    if {$bank == 2} {
      lappend macros {}
    }
    for {set half 0} {$half < 2} {incr half} {
      lappend macros [dict get $pairs $pair bank $bank $half]
    }
  }
  return $macros
}

# -----------------------------------------------------------------------------
# Geometry
# -----------------------------------------------------------------------------

set pe_master   [[dict get $pes 0] getMaster]
set pe_width    [to_um [$pe_master getWidth]]
set pe_height   [to_um [$pe_master getHeight]]
set bank_inst   [dict get $pairs 0 bank 0 0]
set bank_width  [to_um [[$bank_inst getMaster] getWidth]]
set bank_height [to_um [[$bank_inst getMaster] getHeight]]
set core_x      [to_um [$core xMin]]
set core_top    [to_um [$core yMax]]

set pe_pitch   [expr {$pe_height + $pe_gap}]
set band       [expr {2 * $pe_pitch}]
set bank_gap   [expr {($band - $slots * $bank_height) / $slots}]
set pe_x       [expr {[to_um [$core xMax]] - $pe_width - $pe_snap}]
set banks_end  [expr {$core_x + $west_channel + $columns * $bank_width + ($columns - 1) * $bank_channel}]

if {$rows * $pe_pitch > [to_um [$core dy]] || $bank_gap < 0} {
  error [format "np_group_macros: %.1f um of PEs in a core of %.1f um" \
    [expr {$rows * $pe_pitch}] [to_um [$core dy]]]
}
if {$pe_x - $banks_end < $pe_channel} {
  error [format "np_group_macros: %.1f um between banks and PEs, %.1f um needed" \
    [expr {$pe_x - $banks_end}] $pe_channel]
}

# -----------------------------------------------------------------------------
# PEs
# -----------------------------------------------------------------------------

dict for {lane inst} $pes {
  place_fixed $inst $pe_x [expr {$core_top - ($lane + 1) * $pe_pitch + $pe_gap / 2}]
}

# -----------------------------------------------------------------------------
# Bands
# -----------------------------------------------------------------------------

set spare {}
for {set pair 0} {$pair < $rows / 2} {incr pair} {
  set top [expr {$core_top - $pair * $band}]
  foreach inst [pair_macros $pairs $pair] place $order {
    lassign $place column slot
    set x [expr {$core_x + $west_channel + $column * ($bank_width + $bank_channel)}]
    set y [expr {$top - $bank_gap / 2 - ($slot + 1) * $bank_height - $slot * $bank_gap}]
    if {$inst eq {}} {
      lappend spare [list $x $y]
    } else {
      place_fixed $inst $x $y
    }
  }
}

# Norm ring in the spare slots of the middle bands
set index 1
foreach inst $ring {
  place_fixed $inst {*}[lindex $spare $index]
  incr index
}

puts [format "np_group_macros: %d PEs at x %.2f um, %d register files in %d columns, %.2f um row gaps" \
  [dict size $pes] $pe_x [expr {7 * $rows + [llength $ring]}] $columns $bank_gap]
