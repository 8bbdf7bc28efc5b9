-f dv/unit/regs/regs_rtl.f
rtl/dgv_fifo_checker.sv
rtl/dgv_regs_checker.sv
rtl/dgv_regs_props.sv
dv/unit/regs/tb_regs.sv
