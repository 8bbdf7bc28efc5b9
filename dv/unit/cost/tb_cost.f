-f rtl/mem_models.f
-f dv/unit/cost/cost_rtl.f
rtl/dgv_cost_checker.sv
rtl/dgv_pyramid_checker.sv
rtl/dgv_cost_cover.sv
rtl/dgv_pyramid_cover.sv
dv/unit/cost/tb_cost_mem.sv
dv/unit/cost/tb_cost.sv
