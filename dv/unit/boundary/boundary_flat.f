-f dv/unit/boundary/boundary_rtl.f
syn/dgv_boundary_flat.sv
