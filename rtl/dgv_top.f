rtl/dgv_pkg.sv
rtl/dgv_np_pkg.sv
rtl/dgv_cost_pkg.sv
rtl/dgv_axil_if.sv
rtl/dgv_axi_if.sv
rtl/dgv_job_if.sv
rtl/dgv_tile_if.sv
rtl/dgv_rd_if.sv
rtl/dgv_wr_if.sv
rtl/dgv_dma_ctrl_if.sv
rtl/dgv_post_if.sv
rtl/dgv_pixel_if.sv
rtl/dgv_hazard_if.sv
rtl/dgv_cost_if.sv
rtl/dgv_pe_if.sv
rtl/dgv_belief_if.sv
rtl/dgv_bnd_if.sv
rtl/dgv_ram_1r1w.sv
rtl/dgv_ram_1rw.sv
rtl/dgv_reset_stage.sv
rtl/dgv_fifo.sv
rtl/dgv_arb_rr.sv
rtl/dgv_div_iter.sv
rtl/dgv_regs_check.sv
rtl/dgv_regs.sv
rtl/dgv_sched_grid.sv
rtl/dgv_sched.sv
rtl/dgv_rdma.sv
rtl/dgv_wdma.sv
rtl/dgv_cost_pixbuf.sv
rtl/dgv_cost_reads.sv
rtl/dgv_cost_slots.sv
rtl/dgv_cost_tile.sv
rtl/dgv_cost_walk.sv
rtl/dgv_cost_window.sv
rtl/dgv_cost_census.sv
rtl/dgv_cost_blend.sv
rtl/dgv_cost_fill.sv
rtl/dgv_cost.sv
rtl/dgv_pyramid.sv
rtl/dgv_np_addr.sv
rtl/dgv_np_cost.sv
rtl/dgv_np_group_cost.sv
rtl/dgv_np_msgmem.sv
rtl/dgv_np_norm.sv
rtl/dgv_np_vimp.sv
rtl/dgv_np_group_records.sv
rtl/dgv_np_himp.sv
rtl/dgv_np_hexp.sv
rtl/dgv_np_export.sv
rtl/dgv_np_seed.sv
rtl/dgv_np_group_seed.sv
rtl/dgv_np_delay.sv
rtl/dgv_np_stage_line.sv
rtl/dgv_np_seq.sv
rtl/dgv_np_prefetch.sv
rtl/dgv_np_chain.sv
rtl/dgv_recip_rom.sv
rtl/dgv_pe.sv
rtl/dgv_np_lanes.sv
rtl/dgv_np_group.sv
rtl/dgv_np_north_copy.sv
rtl/dgv_np_core.sv
rtl/dgv_np_array.sv
rtl/dgv_select_track.sv
rtl/dgv_select_div.sv
rtl/dgv_select_layout.sv
rtl/dgv_select_pack.sv
rtl/dgv_select.sv
rtl/dgv_boundary_layout.sv
rtl/dgv_boundary_fetch.sv
rtl/dgv_boundary_seed.sv
rtl/dgv_boundary_export.sv
rtl/dgv_boundary.sv
rtl/dgv_request_mux.sv
rtl/dgv_engine_ctrl.sv
rtl/dgv_engine.sv
rtl/dgv_post_fifo.sv
rtl/dgv_post_rob.sv
rtl/dgv_post_writer.sv
rtl/dgv_median9.sv
rtl/dgv_div_pipe.sv
rtl/dgv_postfilter_read.sv
rtl/dgv_postfilter.sv
rtl/dgv_upsample_requests.sv
rtl/dgv_upsample_fetch.sv
rtl/dgv_upsample_mean.sv
rtl/dgv_upsample_window.sv
rtl/dgv_upsample_weight.sv
rtl/dgv_upsample.sv
rtl/dgv_top.sv
