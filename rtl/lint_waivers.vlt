// =============================================================================
// lint_waivers.vlt  Verilator lint waivers
// =============================================================================

`verilator_config

// The package holds the specification's limits and encodings for every unit,
// and a build of one unit uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/dgv_pkg.sv"
