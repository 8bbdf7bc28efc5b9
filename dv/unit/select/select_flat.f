-f dv/unit/select/select_rtl.f
rtl/dgv_select_flat.sv
