rtl/dgv_pkg.sv
rtl/dgv_job_if.sv
rtl/dgv_tile_if.sv
rtl/dgv_dma_ctrl_if.sv
rtl/dgv_post_if.sv
rtl/dgv_sched_grid.sv
rtl/dgv_select_layout.sv
rtl/dgv_sched.sv
syn/dgv_sched_flat.sv
