# =============================================================================
# dgv_np_group.row8.eqy  Lane group at first row 8 against a mutant
# =============================================================================

# gold.f and gate.f are written by prove.sh into the folder it runs in. The
# lanes, norms, cost, record and seed parts and the register file macros are
# read as black boxes, so their ports are matched and the proof covers the
# group's own logic and its message memory. The RAM wrappers are not boxed,
# because a box takes the widths of the default parameters. Each group of the
# array has its own setup, because the first row decides which lane edges
# leave the tile.
[gold]
read_slang -f gold.f --top dgv_np_group -G FirstRow=8 --blackboxed-module dgv_np_lanes --blackboxed-module dgv_np_norm --blackboxed-module dgv_np_group_cost --blackboxed-module dgv_np_group_records --blackboxed-module dgv_np_group_seed --blackboxed-module fakeregfile_128x64
prep -top dgv_np_group

[gate]
read_slang -f gate.f --top dgv_np_group -G FirstRow=8 --blackboxed-module dgv_np_lanes --blackboxed-module dgv_np_norm --blackboxed-module dgv_np_group_cost --blackboxed-module dgv_np_group_records --blackboxed-module dgv_np_group_seed --blackboxed-module fakeregfile_128x64
prep -top dgv_np_group

# The outer values and the border copies are left unmatched, so they are
# proved through the lane message registers that read them
[match dgv_np_group]
gold-nomatch copy_out*
gold-nomatch outer_msg*
gold-nomatch u_msgmem.outer_msg*
gate-nomatch copy_out*
gate-nomatch outer_msg*
gate-nomatch u_msgmem.outer_msg*

[collect *]
join *

[strategy sat]
use sat
depth 5
