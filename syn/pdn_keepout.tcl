# =============================================================================
# pdn_keepout.tcl  Supply straps kept off register-file pin edges
# =============================================================================

# Wide M6 straps cross every pin edge of a register file, and the pins beneath
# them can only reach a free M6 track by a jog along the one M5 track at the
# edge, where neighbouring pins already have their vias. M5 straps on or next
# to that track close it altogether. Obstructions on M5 and M6 along each pin
# edge make the grid cut its straps there. They are removed again once the
# grid is built (pdn_release.tcl), so the router may use both layers there.

source [file join [file dirname [info script]] macro_edges.tcl]

set ::pdn_keepouts {}
foreach inst [macro_edge_insts] {
  foreach layer_name {M5 M6} {
    set layer [[ord::get_db_tech] findLayer $layer_name]
    lappend ::pdn_keepouts [odb::dbObstruction_create [ord::get_db_block] $layer {*}[macro_edge_band $inst]]
  }
}
puts "pdn_keepout: [llength $::pdn_keepouts] supply keep-outs along register-file pin edges"
