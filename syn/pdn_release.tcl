# =============================================================================
# pdn_release.tcl  Keep-outs of pdn_keepout.tcl removed after the grid
# =============================================================================

if {![info exists ::pdn_keepouts]} {
  error "pdn_release: no keep-outs recorded, pdn_keepout.tcl has not run"
}
foreach obstruction $::pdn_keepouts {
  odb::dbObstruction_destroy $obstruction
}
puts "pdn_release: [llength $::pdn_keepouts] supply keep-outs removed"
set ::pdn_keepouts {}
