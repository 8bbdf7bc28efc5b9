-f dv/unit/boundary/boundary_rtl.f
rtl/dgv_boundary_flat.sv
