# =============================================================================
# np_group_pins.tcl  Pins of a lane group on its three outer edges
# =============================================================================

# Groups stand in a column with the core to their west. The chain inputs and
# exit outputs lie on the west edge, spread from north to south in eight
# bands, one per row, and the bits of a per-row output bus lie in their row's
# band. The ports to the groups above and below lie on the north and south
# edges: north_in and south_out share one set of x positions and north_out
# and south_in another, so the pins of abutting groups meet. Every pin is
# fixed here, so the abstract of the floorplan already shows the final pins.

set block [ord::get_db_block]
set die   [$block getDieArea]
set core  [$block getCoreArea]

set rows          8
set row_buses     {belief exit_word}
set west_layer    M4
set edge_layer    M5
set edge_end      3.0
set pe_clearance  3.0

# M5 supply straps of the core grid (np_group_pdn.tcl)
set strap_offset  0.300
set strap_pitch   5.4
set strap_width   0.312
set strap_margin  0.1

# Hooks of the flow run inside a procedure, so procedures here take every
# value as an argument
proc to_um {value} {
  return [expr {double($value) / [[ord::get_db_block] getDbUnitsPerMicron]}]
}

proc place_fixed_pin {name layer x y} {
  place_pin -pin_name $name -layer $layer -location [list $x $y] -force_to_die_boundary
}

# -----------------------------------------------------------------------------
# Ports by bus
# -----------------------------------------------------------------------------

set buses [dict create]
foreach bterm [$block getBTerms] {
  if {[[$bterm getNet] getSigType] in {POWER GROUND}} {
    continue
  }
  set name [$bterm getName]
  if {[regexp {^(.+)\[([0-9]+)\]$} $name -> bus index]} {
    dict lappend buses $bus [list $index $name]
  } else {
    dict lappend buses $name [list 0 $name]
  }
}

proc bus_bits {buses bus} {
  return [lmap entry [lsort -integer -index 0 [dict get $buses $bus]] {lindex $entry 1}]
}

foreach bus {clk rst_n north_in north_out south_in south_out} {
  if {![dict exists $buses $bus]} {
    error "np_group_pins: no port $bus"
  }
}
foreach {first second} {north_in south_out north_out south_in north_in north_out} {
  if {[llength [bus_bits $buses $first]] != [llength [bus_bits $buses $second]]} {
    error "np_group_pins: $first and $second differ in width"
  }
}

# -----------------------------------------------------------------------------
# West edge
# -----------------------------------------------------------------------------

# Ports that serve all rows, dealt into the bands in bus order
set shared {}
set banded [dict create]
for {set row 0} {$row < $rows} {incr row} {
  dict set banded $row {}
}
foreach bus [lsort [dict keys $buses]] {
  if {$bus in {clk rst_n north_in north_out south_in south_out}} {
    continue
  }
  set bits [bus_bits $buses $bus]
  if {$bus in $row_buses && [llength $bits] % $rows == 0} {
    set per_row [expr {[llength $bits] / $rows}]
    for {set row 0} {$row < $rows} {incr row} {
      dict lappend banded $row {*}[lrange $bits [expr {$row * $per_row}] [expr {($row + 1) * $per_row - 1}]]
    }
  } else {
    lappend shared {*}$bits
  }
}

set west {}
set per_band [expr {([llength $shared] + $rows - 1) / $rows}]
for {set row 0} {$row < $rows} {incr row} {
  lappend west {*}[lrange $shared [expr {$row * $per_band}] [expr {($row + 1) * $per_band - 1}]]
  lappend west {*}[dict get $banded $row]
  if {$row == $rows / 2 - 1} {
    lappend west clk rst_n
  }
}

# Row 0 lies at the north end
set west_x    [to_um [$die xMin]]
set west_top  [expr {[to_um [$core yMax]] - $edge_end}]
set west_low  [expr {[to_um [$core yMin]] + $edge_end}]
set west_step [expr {($west_top - $west_low) / ([llength $west] - 1)}]
set index 0
foreach name $west {
  place_fixed_pin $name $west_layer $west_x [expr {$west_top - $index * $west_step}]
  incr index
}

# -----------------------------------------------------------------------------
# North and south edges
# -----------------------------------------------------------------------------

# Between the west pin edge and the PE column, off the M5 supply straps
set pe_master [[ord::get_db] findMaster dgv_pe]
if {$pe_master eq "NULL"} {
  error "np_group_pins: no dgv_pe abstract loaded"
}
set edge_left  [expr {[to_um [$core xMin]] + 10.0}]
set edge_right [expr {[to_um [$core xMax]] - [to_um [$pe_master getWidth]] - $pe_clearance}]
set core_x     [to_um [$core xMin]]

set pairs {}
foreach inner [bus_bits $buses north_in] outer [bus_bits $buses north_out] {
  lappend pairs $inner $outer
}

set track 0.048
set free  {}
for {set x [expr {ceil($edge_left / $track) * $track}]} {$x <= $edge_right} {set x [expr {$x + $track}]} {
  set phase [expr {fmod($x - $core_x - $strap_offset + $strap_margin, $strap_pitch)}]
  if {$phase < 0} {
    set phase [expr {$phase + $strap_pitch}]
  }
  if {$phase > $strap_width + 2 * $strap_margin} {
    lappend free $x
  }
}
if {[llength $free] < [llength $pairs]} {
  error "np_group_pins: [llength $free] places for [llength $pairs] pins on the north edge"
}

set north_y [to_um [$die yMax]]
set south_y [to_um [$die yMin]]
set spacing [expr {double([llength $free] - 1) / ([llength $pairs] - 1)}]
set mate    [dict create]
foreach inner [bus_bits $buses north_in] outer [bus_bits $buses south_out] {
  dict set mate $inner $outer
}
foreach inner [bus_bits $buses north_out] outer [bus_bits $buses south_in] {
  dict set mate $inner $outer
}

set index 0
foreach name $pairs {
  set x [lindex $free [expr {int(round($index * $spacing))}]]
  place_fixed_pin $name $edge_layer $x $north_y
  place_fixed_pin [dict get $mate $name] $edge_layer $x $south_y
  incr index
}

# The track snap of place_pin must leave each pair of mates level
dict for {name other} $mate {
  set here  [[lindex [[$block findBTerm $name] getBPins] 0] getBBox]
  set there [[lindex [[$block findBTerm $other] getBPins] 0] getBBox]
  if {[$here xMin] != [$there xMin] || [$here xMax] != [$there xMax]} {
    error "np_group_pins: $name and $other are not level"
  }
}

puts [format "np_group_pins: %d pins on the west edge at %.3f um, %d on each of the north and south edges" \
  [llength $west] $west_step [llength $pairs]]
