rtl/dgv_pkg.sv
rtl/dgv_axil_if.sv
rtl/dgv_job_if.sv
rtl/dgv_ram_1r1w.sv
rtl/dgv_fifo.sv
rtl/dgv_div_iter.sv
rtl/dgv_regs_check.sv
rtl/dgv_regs.sv
syn/dgv_regs_flat.sv
