# =============================================================================
# dgv_np_group.eqy  Lane group against a mutant, for every group index
# =============================================================================

# gold.f and gate.f are written by prove.sh into the folder it runs in. The
# group index is a free input, so the proof covers every group of the array.
# The PEs and the register file macros are read as black boxes, so their ports
# are matched. No part that takes the first row is boxed, so that the first
# row is formed from the index inside every partition that reads it. The RAM
# wrappers are not boxed, because a box takes the widths of the default
# parameters.
[gold]
read_slang -f gold.f --top dgv_np_group --blackboxed-module dgv_pe --blackboxed-module fakeregfile_128x64
prep -top dgv_np_group

[gate]
read_slang -f gate.f --top dgv_np_group --blackboxed-module dgv_pe --blackboxed-module fakeregfile_128x64
prep -top dgv_np_group

# The outer values and the border copies are left unmatched, so they are
# proved through the lane message registers that read them. The first row and
# the row terms of the lane message select are left unmatched too, so that the
# select's partition knows which group holds row 0.
[match dgv_np_group]
gold-nomatch *first_row
gold-nomatch u_msgmem.*in_tile*
gold-nomatch u_msgmem.*row
gold-nomatch u_msgmem.*odd
gold-nomatch copy_out*
gold-nomatch outer_msg*
gold-nomatch u_msgmem.outer_msg*
gate-nomatch *first_row
gate-nomatch u_msgmem.*in_tile*
gate-nomatch u_msgmem.*row
gate-nomatch u_msgmem.*odd
gate-nomatch copy_out*
gate-nomatch outer_msg*
gate-nomatch u_msgmem.outer_msg*

[collect *]
join *

[strategy sat]
use sat
depth 5
