-f dv/unit/select/select_rtl.f
syn/dgv_select_flat.sv
