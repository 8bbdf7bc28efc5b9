dgv_pkg.sv
dgv_axil_if.sv
dgv_job_if.sv
dgv_ram_1r1w.sv
dgv_fifo.sv
dgv_regs_check.sv
dgv_regs.sv
dgv_fifo_checker.sv
dgv_regs_checker.sv
dgv_regs_formal.sv
