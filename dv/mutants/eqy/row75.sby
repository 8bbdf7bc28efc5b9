# =============================================================================
# row75.sby  Lane group copy reads, original against row 75
# =============================================================================

# gold.f is written by prove.sh into the folder it runs in. Every part of the
# group whose output cannot reach the copy addresses, enables or the lanes'
# bypass flags is a black box with free outputs.
[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -f ../../gold.f dgv_np_group_copy_proof.sv --top dgv_np_group_copy_proof --blackboxed-module dgv_pe --blackboxed-module dgv_np_msgmem --blackboxed-module dgv_np_norm --blackboxed-module dgv_np_group_cost --blackboxed-module dgv_np_group_records --blackboxed-module dgv_np_group_seed --blackboxed-module fakeregfile_128x64
prep -top dgv_np_group_copy_proof
cutpoint -blackbox

[files]
dgv_np_group_copy_proof.sv
