# Tiles issued once each and the job length of the scheduler on a job of two
# levels with two outer iterations each, the job length with errors and
# aborts, and a cover run of a finished job
[tasks]
tiles
faults
cover

[options]
vcd_sim on
tiles: mode bmc
tiles: depth 60
faults: mode bmc
faults: depth 60
cover: mode cover
cover: depth 70

[engines]
smtbmc bitwuzla

[script]
tiles: read_slang -D FORMAL -f sched.f --top dgv_sched_formal
faults: read_slang -D FORMAL -f sched.f -G Faults=1 --top dgv_sched_formal
cover: read_slang -D FORMAL -f sched.f --top dgv_sched_formal
prep -top dgv_sched_formal

# The raw-map layout only gates the post-pass, which the proof job has none of
cutpoint c:u_sched.u_sched.u_layout.*
chformal -remove -cover c:* c:u_sched.u_sched.u_sched_props.* %d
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
../../rtl/dgv_sched_flat.sv
../../rtl/dgv_sched_props.sv
dgv_sched_formal.sv
