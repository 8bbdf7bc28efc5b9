# =============================================================================
# dgv_pe.eqy  Equivalence of the processing element and a mutant
# =============================================================================

# gold.f and gate.f are written by prove.sh into the folder it runs in
[gold]
read_slang -f gold.f --top dgv_pe
prep -top dgv_pe

[gate]
read_slang -f gate.f --top dgv_pe
prep -top dgv_pe

[collect *]
join *

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
