# Bounded proof of the register checker with a free-latency descriptor check,
# 30 cycles from reset, and a cover run of its cover statements
[tasks]
proof
cover

[options]
vcd_sim on
proof: mode bmc
proof: depth 30
cover: mode cover
cover: depth 30

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -f regs.f --top dgv_regs_formal
prep -top dgv_regs_formal

# Scheduler rules are the environment
chformal -assert2assume c:*.a_done_running
# The record FIFO keeps only its handshake rules here, because its own proof
# covers the rest
chformal -remove -assert c:*.u_records.u_checker.* c:*.a_push_full c:*.a_pop_empty %u %d
chformal -remove -cover c:* c:u_regs.u_regs_checker.* %d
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
dgv_regs_check.sv
dgv_regs_formal.sv
