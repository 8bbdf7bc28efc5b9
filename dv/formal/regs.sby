# Bounded proofs of the register checker and of the completion records with a
# free-latency descriptor check, 30 cycles from reset, split by property so
# that they run in parallel, and a cover run of their cover statements
[tasks]
port
queue
shadow
records
cover

[options]
vcd_sim on
port: mode bmc
port: depth 30
queue: mode bmc
queue: depth 30
shadow: mode bmc
shadow: depth 30
records: mode bmc
records: depth 30
cover: mode cover
cover: depth 30

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -f regs.f dgv_regs_props.sv --top dgv_regs_formal
prep -top dgv_regs_formal

# Scheduler rules are the environment
chformal -assert2assume c:*.a_done_running
# The record FIFO keeps only its handshake rules here, because its own proof
# covers the rest
chformal -remove -assert c:*.u_records.u_checker.* c:*.a_push_full c:*.a_pop_empty %u %d
chformal -remove -cover c:* c:u_regs.u_regs_checker.* c:u_regs.u_regs_props.* %u %d

# Port rules, queue rules, shadow set rules and records, one group per task
port: chformal -remove -assert c:u_regs.u_regs_checker.a_queue_bound c:u_regs.u_regs_checker.a_record_* %u c:u_regs.u_regs_checker.a_pop_record_free %u c:u_regs.u_regs_checker.a_token_* %u c:u_regs.u_regs_checker.a_start_held %u c:u_regs.u_regs_checker.a_desc_* %u c:u_regs.u_regs_checker.a_abort_* %u c:u_regs.u_regs_props.* %u
queue: chformal -remove -assert c:* c:u_regs.u_regs_checker.a_queue_bound c:u_regs.u_regs_checker.a_record_* %u c:u_regs.u_regs_checker.a_pop_record_free %u c:u_regs.u_regs_checker.a_token_* %u c:u_regs.u_regs_checker.a_abort_* %u %d
shadow: chformal -remove -assert c:* c:u_regs.u_regs_checker.a_start_held c:u_regs.u_regs_checker.a_desc_* %u %d
records: chformal -remove -assert c:* c:u_regs.u_regs_props.* %d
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
