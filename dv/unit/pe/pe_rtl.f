rtl/dgv_pkg.sv
rtl/dgv_pe_if.sv
rtl/dgv_belief_if.sv
rtl/dgv_recip_rom.sv
rtl/dgv_pe.sv
rtl/dgv_np_lanes.sv
