-f dv/unit/pe/pe_rtl.f
rtl/dgv_pe_checker.sv
rtl/dgv_pe_cover.sv
dv/unit/pe/tb_pe.sv
