# =============================================================================
# macro_edges.tcl  Pin edges of the register-file macros
# =============================================================================

set ::macro_edge_masters {fakeregfile_*}
set ::macro_edge_probe   {rdata_out[0]}

# Keep-out for supply straps along a pin edge, in um outwards and inwards
set ::macro_edge_outside 2.0
set ::macro_edge_inside  0.2

# -----------------------------------------------------------------------------
# Queries
# -----------------------------------------------------------------------------

proc macro_edge_insts {} {
  set insts {}
  foreach inst [[ord::get_db_block] getInsts] {
    set master [$inst getMaster]
    if {[$master isBlock] && [string match $::macro_edge_masters [$master getName]]} {
      lappend insts $inst
    }
  }
  return $insts
}

# Signed x of the pin edge: positive for pins on the right, negative on the left
proc macro_edge_x {inst} {
  set probe [$inst findITerm $::macro_edge_probe]
  if {$probe eq "NULL"} {
    error "macro_edges: [$inst getName] has no pin $::macro_edge_probe"
  }
  set pin [$probe getBBox]
  set box [$inst getBBox]
  if {[$pin xMin] + [$pin xMax] < [$box xMin] + [$box xMax]} {
    return [expr {-[$box xMin]}]
  }
  return [$box xMax]
}

proc macro_edge_band {inst} {
  set edge    [macro_edge_x $inst]
  set box     [$inst getBBox]
  set outside [ord::microns_to_dbu $::macro_edge_outside]
  set inside  [ord::microns_to_dbu $::macro_edge_inside]
  if {$edge < 0} {
    set edge [expr {-$edge}]
    return [list [expr {$edge - $outside}] [$box yMin] [expr {$edge + $inside}] [$box yMax]]
  }
  return [list [expr {$edge - $inside}] [$box yMin] [expr {$edge + $outside}] [$box yMax]]
}
