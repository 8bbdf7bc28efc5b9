# =============================================================================
# row81.pe.sby  PE outputs when zero-edge messages change
# =============================================================================

# gold.f is written by prove.sh into the folder it runs in. The multiplies of
# the norm are cut, because the products are loaded from sums that the proof
# shows equal.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -f ../../gold.f dgv_pe_zero_proof.sv --top dgv_pe_zero_proof
prep -top dgv_pe_zero_proof
cutpoint w:*part_q*

[files]
dgv_pe_zero_proof.sv
