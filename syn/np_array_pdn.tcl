# =============================================================================
# np_array_pdn.tcl  Supply grid over register files and lane groups
# =============================================================================

# The core strip takes the grid of the register-file strategy (rails, M5 and
# M6 straps) with M7 and M8 straps on top. The M8 straps run on over the
# columns of groups and tie into the M7 supply straps that are the pins of
# each lane group. Below M8 no strap is drawn over a column: M5 to M7 are
# kept out there while the grid is built, because the gaps between groups
# carry the M5 pins that join a group to its neighbours. The keep-outs join
# those of pdn_keepout.tcl, so pdn_release.tcl removes them with the rest.

add_global_connection -net VDD -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net VSS -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect

set_voltage_domain -name CORE -power VDD -ground VSS

# -----------------------------------------------------------------------------
# Column keep-out
# -----------------------------------------------------------------------------

set block  [ord::get_db_block]
set groups {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] eq "dgv_np_group"} {
    lappend groups $inst
  }
}
if {[llength $groups] == 0} {
  error "np_array_pdn: no dgv_np_group block"
}

# One keep-out over each column of groups, which covers the gaps between them
set columns [dict create]
foreach inst $groups {
  set box [$inst getBBox]
  set key [$box xMin]
  if {![dict exists $columns $key]} {
    dict set columns $key [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
  }
  lassign [dict get $columns $key] x_low y_low x_high y_high
  dict set columns $key [list $x_low [expr {min($y_low, [$box yMin])}] $x_high [expr {max($y_high, [$box yMax])}]]
}

if {![info exists ::pdn_keepouts]} {
  error "np_array_pdn: no keep-out list, pdn_keepout.tcl has not run"
}
dict for {key area} $columns {
  foreach layer_name {M5 M6 M7} {
    set layer [[ord::get_db_tech] findLayer $layer_name]
    lappend ::pdn_keepouts [odb::dbObstruction_create $block $layer {*}$area]
  }
}

# -----------------------------------------------------------------------------
# Core grid
# -----------------------------------------------------------------------------

define_pdn_grid -name top -voltage_domains CORE -pins M8
add_pdn_stripe -grid top -layer M1 -width 0.018 -pitch 0.54 -offset 0 -followpins
add_pdn_stripe -grid top -layer M2 -width 0.018 -pitch 0.54 -offset 0 -followpins
add_pdn_stripe -grid top -layer M5 -width 0.12  -spacing 0.072 -pitch 5.4  -offset 0.300
add_pdn_stripe -grid top -layer M6 -width 0.288 -spacing 0.096 -pitch 5.4  -offset 0.513
add_pdn_stripe -grid top -layer M7 -width 0.288 -spacing 0.096 -pitch 10.8 -offset 2.0
add_pdn_stripe -grid top -layer M8 -width 0.32  -spacing 0.16  -pitch 10.8 -offset 2.0
add_pdn_connect -grid top -layers {M1 M2}
add_pdn_connect -grid top -layers {M2 M5}
add_pdn_connect -grid top -layers {M5 M6}
add_pdn_connect -grid top -layers {M6 M7}
add_pdn_connect -grid top -layers {M7 M8}

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------

set register_files {}
foreach inst [$block getInsts] {
  set master [[$inst getMaster] getName]
  if {[string match fakeregfile_* $master] && $master ni $register_files} {
    lappend register_files $master
  }
}

if {[llength $register_files] > 0} {
  define_pdn_grid -name register_files -voltage_domains CORE -macro -cells $register_files \
    -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid register_files -layers {M4 M5}
}

define_pdn_grid -name groups -voltage_domains CORE -macro -cells dgv_np_group \
  -halo {0.5 0.5 0.5 0.5}
add_pdn_connect -grid groups -layers {M7 M8}
