# =============================================================================
# dgv_select_div.eqy  Equivalence of the selection divider and a mutant
# =============================================================================

# gold.f and gate.f are written by prove.sh into the folder it runs in
[gold]
read_slang -f gold.f --top dgv_select_div
prep -top dgv_select_div

[gate]
read_slang -f gate.f --top dgv_select_div
prep -top dgv_select_div

[collect *]
join *

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
