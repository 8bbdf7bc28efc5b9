# =============================================================================
# synth.tcl  Synthesis of one top at the slow corner
# =============================================================================

set top      $env(SYNTH_TOP)
set out_dir  $env(SYNTH_OUT)
set sources  $env(SYNTH_SOURCES)
set params   $env(SYNTH_PARAMS)
set libs     $env(SYNTH_LIBS)
set lefs     $env(SYNTH_LEFS)
set sdc      $env(SYNTH_SDC)

# -----------------------------------------------------------------------------
# Libraries and sources
# -----------------------------------------------------------------------------

set_thread_count $env(SYNTH_THREADS)
read_liberty {*}$libs
read_lef {*}$lefs
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  set_dont_use $pattern
}
set design_rules [list -same_polarity]
if {[info exists env(SYNTH_KEEP_MACROS)] && $env(SYNTH_KEEP_MACROS) ne ""} {
  lappend design_rules -keep_macros
}
set_design_rules {*}$design_rules

# Large repeated units are built once, which keeps the whole design in memory
if {[info exists env(SYNTH_KEEP)] && $env(SYNTH_KEEP) ne ""} {
  set_keep_hierarchy -ports {*}$env(SYNTH_KEEP)
}

# Hard blocks stay instances, timed by the model written from their own layout
set read_args [list -top $top]
if {[info exists env(SYNTH_BLOCKS)]} {
  foreach block $env(SYNTH_BLOCKS) {
    lappend read_args -blackbox $block
  }
}
foreach param $params {
  lappend read_args -parameter [string range $param 2 end]
}
read_rtl {*}$read_args {*}$sources

# -----------------------------------------------------------------------------
# Constraints
# -----------------------------------------------------------------------------

read_sdc $sdc

# A unit alone sends rst_n to all of its registers on a net that has no
# buffers before placement, so its paths would make the whole clock look late
# here. The unit's layout times them once the net is buffered. In dgv_top the
# port drives only the reset stage in front of each unit and is timed like
# any other input.
if {$top ne "dgv_top" && [llength [get_ports -quiet rst_n]] > 0} {
  set_false_path -from [get_ports rst_n]
}

# -----------------------------------------------------------------------------
# Build and reports
# -----------------------------------------------------------------------------

synthesize -stages $out_dir/stages
write_netlist $out_dir/$top.v
report_results > $out_dir/results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 10 > $out_dir/worst_paths.txt
report_checks -path_count 200 -format end > $out_dir/endpoints.txt
report_cell_usage -flat > $out_dir/cells.txt
report_memories > $out_dir/memories.txt

# Paths of the reset pin and of the reset registers in front of the units
if {$top eq "dgv_top"} {
  set reset_report $out_dir/reset_paths.txt
  report_checks -from [get_ports rst_n] -path_count 40 -format end > $reset_report
  report_checks -from [get_ports rst_n] >> $reset_report
  report_checks -from [get_pins -hierarchical *_reset/unit_rst_n*/CLK] -path_count 40 -format end >> $reset_report
  report_checks -from [get_pins -hierarchical *_reset/unit_rst_n*/CLK] >> $reset_report
}
