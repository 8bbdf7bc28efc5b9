// =============================================================================
// lint_waivers.vlt  Verilator lint waivers
// =============================================================================

`verilator_config

// The package holds the specification's limits and encodings for every unit,
// and a build of one unit uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/dgv_pkg.sv"

// abort is the natural name of the job interface's abort request; the word only
// matters to C++ code, which Verilator renames for itself
lint_off -rule SYMRSVDWORD -file "*rtl/dgv_job_if.sv" -match "*abort*"

// The message array only drives beliefs, so its unit build neither lends nor
// returns the selection credits that share the belief interface
lint_off -rule UNUSEDSIGNAL -file "*rtl/dgv_belief_if.sv" -match "*'credit'"
lint_off -rule UNUSEDPARAM -file "*rtl/dgv_belief_if.sv" -match "*'Credits'"

// Only the boundary unit reads a tile's release, so the unit builds that leave
// out the scheduler neither drive nor read it
lint_off -rule UNUSEDSIGNAL -file "*rtl/dgv_tile_if.sv" -match "*proceed*"
