dgv_pkg.sv
dgv_job_if.sv
dgv_tile_if.sv
dgv_dma_ctrl_if.sv
dgv_post_if.sv
dgv_sched_grid.sv
dgv_select_layout.sv
dgv_sched.sv
dgv_sched_flat.sv
dgv_sched_props.sv
dgv_sched_formal.sv
