# =============================================================================
# dgv_regs.eqy  Equivalence of the register block and a mutant
# =============================================================================

# gold.f and gate.f are written by prove.sh into the folder it runs in
[gold]
read_slang -f gold.f --top dgv_regs_flat
prep -top dgv_regs_flat

[gate]
read_slang -f gate.f --top dgv_regs_flat
prep -top dgv_regs_flat

# One partition per matched signal rather than per bit, which is some 20 times
# fewer solver runs
[collect *]
join *

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
