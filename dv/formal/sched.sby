# Tiles issued once each and engine stalls of the scheduler on a job of two
# levels with two outer iterations each, the job length under fixed engine
# timing, the job length of a tile-based job under free engine timing, the
# same rules with errors and aborts, and a cover run of a job
[tasks]
tiles
length
timing
faults
cover

[options]
# Simulating the trace of the reached cover takes far longer than the search,
# and the result needs only the reached cover, so the cover run writes none
~cover: vcd_sim on
cover: vcd off
tiles: mode bmc
tiles: depth 48
length: mode bmc
length: depth 64
timing: mode bmc
timing: depth 52
faults: mode bmc
faults: depth 32
cover: mode cover
cover: depth 70

[engines]
smtbmc bitwuzla

[script]
tiles: read_slang -D FORMAL -f sched.f --top dgv_sched_formal
length: read_slang -D FORMAL -f sched.f -G FixedTiming=1 --top dgv_sched_formal
timing: read_slang -D FORMAL -f sched.f -G BackToBack=1 -G Algorithm=AlgoTile --top dgv_sched_formal
faults: read_slang -D FORMAL -f sched.f -G Faults=1 --top dgv_sched_formal
cover: read_slang -D FORMAL -f sched.f --top dgv_sched_formal
prep -top dgv_sched_formal

# The raw-map layout only gates the post-pass, which the proof job has none of
cutpoint c:u_sched.u_sched.u_layout.*
chformal -remove -cover c:* c:u_sched.u_sched.u_sched_props.* %d

# The job length alone under fixed and free engine timing, and every checker
# rule otherwise
length: chformal -remove -assert c:* c:a_job_length %d
timing: chformal -remove -assert c:* c:a_job_length %d
tiles: chformal -remove -assert c:a_job_length
faults: chformal -remove -assert c:a_job_length
opt_clean

[files]
sched.f
../../rtl/dgv_pkg.sv
../../rtl/dgv_job_if.sv
../../rtl/dgv_tile_if.sv
../../rtl/dgv_dma_ctrl_if.sv
../../rtl/dgv_post_if.sv
../../rtl/dgv_sched_grid.sv
../../rtl/dgv_select_layout.sv
../../rtl/dgv_sched.sv
../../syn/dgv_sched_flat.sv
../../rtl/dgv_sched_props.sv
dgv_sched_formal.sv
