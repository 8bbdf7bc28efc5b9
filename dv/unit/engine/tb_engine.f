-f rtl/mem_models.f
rtl/dgv_pkg.sv
rtl/dgv_np_pkg.sv
rtl/dgv_tile_if.sv
rtl/dgv_cost_if.sv
rtl/dgv_pe_if.sv
rtl/dgv_bnd_if.sv
rtl/dgv_belief_if.sv
rtl/dgv_wr_if.sv
rtl/dgv_ram_1r1w.sv
rtl/dgv_ram_1rw.sv
rtl/dgv_fifo.sv
rtl/dgv_fifo_checker.sv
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
rtl/dgv_np_seq_checker.sv
rtl/dgv_np_hexp_checker.sv
rtl/dgv_np_group_seed_checker.sv
rtl/dgv_nodeplane_checker.sv
rtl/dgv_np_array_checker.sv
rtl/dgv_np_north_copy_checker.sv
rtl/dgv_np_group_cost_checker.sv
rtl/dgv_nodeplane_cover.sv
rtl/dgv_recip_rom.sv
rtl/dgv_pe.sv
rtl/dgv_pe_checker.sv
rtl/dgv_pe_cover.sv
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
rtl/dgv_select_checker.sv
dv/unit/engine/tb_engine.sv
