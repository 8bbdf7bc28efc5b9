rtl/dgv_fifo_checker.sv
rtl/dgv_arb_rr_checker.sv
rtl/dgv_rdma_checker.sv
rtl/dgv_wdma_checker.sv
rtl/dgv_pe_checker.sv
rtl/dgv_np_seq_checker.sv
rtl/dgv_np_hexp_checker.sv
rtl/dgv_np_group_seed_checker.sv
rtl/dgv_nodeplane_checker.sv
rtl/dgv_np_array_checker.sv
rtl/dgv_np_north_copy_checker.sv
rtl/dgv_np_group_cost_checker.sv
rtl/dgv_post_fifo_checker.sv
rtl/dgv_post_rob_checker.sv
rtl/dgv_post_writer_checker.sv
rtl/dgv_postfilter_checker.sv
rtl/dgv_upsample_checker.sv
rtl/dgv_regs_checker.sv
rtl/dgv_sched_checker.sv
rtl/dgv_select_checker.sv
rtl/dgv_request_mux_checker.sv
rtl/dgv_engine_ctrl_checker.sv
rtl/dgv_cost_checker.sv
rtl/dgv_pyramid_checker.sv
rtl/dgv_boundary_checker.sv
rtl/dgv_dma_props.sv
rtl/dgv_dma_props_bind.sv
rtl/dgv_wdma_props.sv
rtl/dgv_regs_props.sv
rtl/dgv_sched_props.sv
rtl/dgv_rdma_cover.sv
rtl/dgv_wdma_cover.sv
rtl/dgv_sched_cover.sv
rtl/dgv_select_cover.sv
rtl/dgv_postfilter_cover.sv
rtl/dgv_upsample_cover.sv
rtl/dgv_cost_cover.sv
rtl/dgv_pyramid_cover.sv
rtl/dgv_nodeplane_cover.sv
rtl/dgv_boundary_cover.sv
rtl/dgv_pe_cover.sv
