-f dv/unit/nodeplane/np_array_flat.f
syn/dgv_np_array16_flat.sv
