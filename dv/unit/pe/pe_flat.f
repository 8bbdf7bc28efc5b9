-f dv/unit/pe/pe_rtl.f
rtl/dgv_msg_array_flat.sv
