# =============================================================================
# macro_pin_keepout.tcl  M5 blockage over each macro's signal pin column
# =============================================================================

# The register-file macros carry their signal pins on M4 at one edge, with
# their own M4 supply stripes 24 nm further in. A pin reached by a via from M5
# gets an M4 patch that runs into those stripes, so M5 is blocked over every
# pin column and the router has to reach the pins on M4 from outside.

set keepout_block [ord::get_db_block]
set keepout_layer [[ord::get_db_tech] findLayer M5]
set keepout_reach [ord::microns_to_dbu 0.1]

# Hard blocks of the design's own layouts have no supply stripes beside their pins
foreach inst [$keepout_block getInsts] {
  if {![[$inst getMaster] isBlock] || ![string match fakeregfile_* [[$inst getMaster] getName]]} {
    continue
  }

  # Extent of the signal pins
  set pins_found 0
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
      continue
    }
    set box [$iterm getBBox]
    if {!$pins_found} {
      lassign [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]] x_low y_low x_high y_high
      set pins_found 1
    } else {
      set x_low  [expr {min($x_low, [$box xMin])}]
      set y_low  [expr {min($y_low, [$box yMin])}]
      set x_high [expr {max($x_high, [$box xMax])}]
      set y_high [expr {max($y_high, [$box yMax])}]
    }
  }
  if {!$pins_found} {
    continue
  }

  # Only a single pin column is covered; a macro with pins on two edges is left alone
  if {$x_high - $x_low > 2 * $keepout_reach} {
    puts "macro_pin_keepout: [$inst getName] has pins on more than one edge, no blockage"
    continue
  }

  odb::dbObstruction_create $keepout_block $keepout_layer \
    [expr {$x_low - $keepout_reach}] $y_low [expr {$x_high + $keepout_reach}] $y_high
  puts "macro_pin_keepout: M5 blocked over the pins of [$inst getName]"
}
