-f dv/unit/nodeplane/nodeplane_rtl.f
rtl/dgv_pe.sv
rtl/dgv_np_lanes.sv
syn/dgv_np_array_flat.sv
