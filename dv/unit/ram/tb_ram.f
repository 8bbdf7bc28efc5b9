-f rtl/mem_models.f
-f dv/unit/ram/ram_rtl.f
dv/unit/ram/tb_ram_1r1w_lane.sv
dv/unit/ram/tb_ram_1rw_lane.sv
dv/unit/ram/tb_ram.sv
