-f rtl/mem_models.f
-f dv/unit/boundary/boundary_rtl.f
rtl/dgv_fifo_checker.sv
rtl/dgv_arb_rr_checker.sv
rtl/dgv_boundary_checker.sv
rtl/dgv_boundary_cover.sv
dv/unit/boundary/tb_boundary.sv
