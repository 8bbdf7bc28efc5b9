-f dv/unit/nodeplane/nodeplane_rtl.f
rtl/dgv_recip_rom.sv
rtl/dgv_pe.sv
rtl/dgv_msg_array.sv
syn/dgv_np_array_flat.sv
