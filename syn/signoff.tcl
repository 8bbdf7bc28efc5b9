# =============================================================================
# signoff.tcl  Sign-off figures of a finished layout
# =============================================================================

# Sourced after the final report. Writes one "name value" line per figure to
# 6_signoff.rpt, so the unit table does not depend on the wording of the
# other reports.

set signoff_file [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set signoff_out  [open $signoff_file w]
set block        [ord::get_db_block]
set dbu          [$block getDbUnitsPerMicron]

# -----------------------------------------------------------------------------
# Cells and area
# -----------------------------------------------------------------------------

set cell_count  0
set macro_count 0
set cell_area   0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP}} {
    continue
  }
  if {[$master isBlock]} {
    incr macro_count
  } else {
    incr cell_count
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core      [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]

puts $signoff_out [format "cells %d" $cell_count]
puts $signoff_out [format "macros %d" $macro_count]
puts $signoff_out [format "area_um2 %.1f" $cell_area]
puts $signoff_out [format "utilization_pct %.1f" [expr {100.0 * $cell_area / $core_area}]]

# -----------------------------------------------------------------------------
# Slack per corner
# -----------------------------------------------------------------------------

# A corner without a timed path writes no line, and the table then fails
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack -group_path_count 1]
    if {[llength $paths] > 0} {
      set slack [get_property [lindex $paths 0] slack]
      puts $signoff_out [format "%s_slack_ps_%s %.1f" $check $corner $slack]
    }
  }
}

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------

set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $signoff_out [format "unrouted_nets %d" $unrouted]

close $signoff_out
