# =============================================================================
# dgv_cost_slots.right.eqy  Equivalence of the right-image slot ring and a mutant
# =============================================================================

# gold.f and gate.f are written by prove.sh into the folder it runs in
[gold]
read_slang -f gold.f --top dgv_cost_slots -G Slots=7
prep -top dgv_cost_slots

[gate]
read_slang -f gate.f --top dgv_cost_slots -G Slots=7
prep -top dgv_cost_slots

# The slot mask and chunk numbers of a group are decoded together, and their
# entries outside the group are never used. They are left unmatched, so they
# are proved through the slot registers as one cone.
[match *]
gold-nomatch alloc_mask
gold-nomatch alloc_chunks

[collect *]
join *

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
