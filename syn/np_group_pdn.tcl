# =============================================================================
# np_group_pdn.tcl  Supply grid of a lane group
# =============================================================================

# The grid of the store and array (np_array_pdn.tcl) with M7 straps on top,
# which are the group's supply pins. A unit that places the group as a hard
# block reaches them from M8, which stays free over the group with M9.

add_global_connection -net VDD -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net VSS -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect

set_voltage_domain -name CORE -power VDD -ground VSS

# -----------------------------------------------------------------------------
# Core grid
# -----------------------------------------------------------------------------

define_pdn_grid -name top -voltage_domains CORE -pins M7
add_pdn_stripe -grid top -layer M1 -width 0.018 -pitch 0.54 -offset 0 -followpins
add_pdn_stripe -grid top -layer M2 -width 0.018 -pitch 0.54 -offset 0 -followpins
add_pdn_stripe -grid top -layer M5 -width 0.12  -spacing 0.072 -pitch 5.4  -offset 0.300
add_pdn_stripe -grid top -layer M6 -width 0.288 -spacing 0.096 -pitch 5.4  -offset 0.513
add_pdn_stripe -grid top -layer M7 -width 0.288 -spacing 0.096 -pitch 10.8 -offset 2.0
add_pdn_connect -grid top -layers {M1 M2}
add_pdn_connect -grid top -layers {M2 M5}
add_pdn_connect -grid top -layers {M5 M6}
add_pdn_connect -grid top -layers {M6 M7}

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------

set register_files {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [[$inst getMaster] getName]
  if {[string match fakeregfile_* $master] && $master ni $register_files} {
    lappend register_files $master
  }
}

define_pdn_grid -name register_files -voltage_domains CORE -macro -cells $register_files \
  -halo {2.0 2.0 2.0 2.0}
add_pdn_connect -grid register_files -layers {M4 M5}

define_pdn_grid -name pe_blocks -voltage_domains CORE -macro -cells dgv_pe \
  -halo {2.0 2.0 2.0 2.0}
add_pdn_connect -grid pe_blocks -layers {M5 M6}
