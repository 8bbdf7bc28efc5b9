# =============================================================================
# row81.sby  Lane group zero-edge values, original against row 81
# =============================================================================

# gold.f is written by prove.sh into the folder it runs in. The PEs, cost RAMs,
# seed expansion and register file macros are black boxes with free outputs,
# because no value they form decides where a changed value goes.
[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -f ../../gold.f dgv_np_group_zero_proof.sv --top dgv_np_group_zero_proof --blackboxed-module dgv_pe --blackboxed-module dgv_np_group_cost --blackboxed-module dgv_np_group_seed --blackboxed-module fakeregfile_128x64
prep -top dgv_np_group_zero_proof
cutpoint -blackbox

[files]
dgv_np_group_zero_proof.sv
