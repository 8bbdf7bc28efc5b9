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

// The lanes give the write-back and belief fields of the beat for their own
// testbench. In a group the PE checker and the store checker read them inside
// the lanes, and the group takes only the words and norms.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dgv_np_group.sv" -match "*'out_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dgv_np_group.sv" -match "*'out_second'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dgv_np_group.sv" -match "*'out_d'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dgv_np_group.sv" -match "*'out_lane_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dgv_np_group.sv" -match "*'lanes_belief_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dgv_np_group.sv" -match "*'lanes_belief_first'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dgv_np_group.sv" -match "*'lanes_belief_last'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dgv_np_group.sv" -match "*'lanes_belief_descending'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dgv_np_group.sv" -match "*'lanes_belief_d'*"

// The store checker reads the norm flags that every group returns, and the core
// takes those of group 0 alone
lint_off -rule UNUSEDSIGNAL -file "*rtl/dgv_np_array.sv" -match "*'flags_result_norm_valid'*"

// The groups are one netlist, so the bottom group drives a south edge that no
// group below reads, and the top group a north edge of which the north copy
// takes only the message
lint_off -rule UNUSEDSIGNAL -file "*rtl/dgv_np_array.sv" -match "*'north_out'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dgv_np_array.sv" -match "*'south_out'*"
