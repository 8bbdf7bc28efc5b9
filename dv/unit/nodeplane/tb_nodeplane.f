-f rtl/mem_models.f
-f dv/unit/nodeplane/nodeplane_rtl.f
rtl/dgv_np_seq_checker.sv
rtl/dgv_np_hexp_checker.sv
rtl/dgv_np_group_seed_checker.sv
rtl/dgv_nodeplane_checker.sv
rtl/dgv_np_array_checker.sv
rtl/dgv_np_north_copy_checker.sv
rtl/dgv_np_group_cost_checker.sv
rtl/dgv_nodeplane_cover.sv
dv/unit/nodeplane/tb_nodeplane_pkg.sv
dv/unit/nodeplane/tb_nodeplane_macro.sv
dv/unit/nodeplane/tb_nodeplane_pe.sv
dv/unit/nodeplane/tb_nodeplane_lanes.sv
dv/unit/nodeplane/tb_nodeplane_import_if.sv
dv/unit/nodeplane/tb_nodeplane.sv
