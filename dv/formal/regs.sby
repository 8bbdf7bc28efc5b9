# Unbounded proof of the register checker and of the completion records with
# a free-latency descriptor check, by k-induction, and a cover run of their
# cover statements
[tasks]
proof
cover

[options]
vcd_sim on
proof: mode prove
proof: depth 4
cover: mode cover
cover: depth 30

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -f regs.f dgv_regs_props.sv --top dgv_regs_formal
prep -top dgv_regs_formal

# Scheduler rules are the environment
chformal -assert2assume c:*.a_done_running
# The record FIFO keeps its handshake, count and pointer rules here, which the
# induction step needs, and its own proof covers the tracked word
chformal -remove -assert c:*.u_records.u_checker.a_token_* c:*.u_records.u_checker.a_first_word %u
chformal -remove -cover c:* c:u_regs.u_regs_checker.* c:u_regs.u_regs_props.* %u %d
opt_clean

[files]
regs.f
../../rtl/dgv_pkg.sv
../../rtl/dgv_axil_if.sv
../../rtl/dgv_job_if.sv
../../rtl/dgv_ram_1r1w.sv
../../rtl/dgv_fifo.sv
../../rtl/dgv_regs.sv
../../rtl/dgv_fifo_checker.sv
../../rtl/dgv_regs_checker.sv
../../rtl/dgv_regs_props.sv
dgv_regs_check.sv
dgv_regs_formal.sv
