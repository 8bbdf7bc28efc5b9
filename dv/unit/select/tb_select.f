-f dv/unit/select/select_rtl.f
rtl/dgv_fifo_checker.sv
rtl/dgv_select_checker.sv
rtl/dgv_select_cover.sv
dv/unit/select/tb_select.sv
