-f dv/unit/pe/pe_rtl.f
syn/dgv_msg_array_flat.sv
