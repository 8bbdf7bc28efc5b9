rtl/dgv_pkg.sv
rtl/dgv_np_pkg.sv
rtl/dgv_ram_1r1w.sv
rtl/dgv_pe.sv
rtl/dgv_np_lanes.sv
rtl/dgv_np_prefetch.sv
rtl/dgv_np_delay.sv
rtl/dgv_np_stage_line.sv
rtl/dgv_np_msgmem.sv
rtl/dgv_np_norm.sv
rtl/dgv_np_group_cost.sv
rtl/dgv_np_group_records.sv
rtl/dgv_np_group_seed.sv
rtl/dgv_np_group.sv
