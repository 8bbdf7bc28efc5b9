# =============================================================================
# dgv_upsample_window.eqy  Equivalence of the upsampler window walk and a mutant
# =============================================================================

# gold.f and gate.f are written by prove.sh into the folder it runs in
[gold]
read_slang -f gold.f --top dgv_upsample_window
prep -top dgv_upsample_window

[gate]
read_slang -f gate.f --top dgv_upsample_window
prep -top dgv_upsample_window

[collect *]
join *

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
