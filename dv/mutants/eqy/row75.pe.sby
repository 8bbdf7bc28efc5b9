# =============================================================================
# row75.pe.sby  PE outputs when bypass-beat messages change
# =============================================================================

# gold.f is written by prove.sh into the folder it runs in. The multiplies of
# the norm are cut, because the products are loaded from registers that the
# proof shows equal.
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -f ../../gold.f dgv_pe_bypass_proof.sv --top dgv_pe_bypass_proof
prep -top dgv_pe_bypass_proof
cutpoint w:u_pe.part_q w:u_other.part_q

[files]
dgv_pe_bypass_proof.sv
