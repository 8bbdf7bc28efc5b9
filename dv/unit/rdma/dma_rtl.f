rtl/dgv_pkg.sv
rtl/dgv_axi_if.sv
rtl/dgv_rd_if.sv
rtl/dgv_wr_if.sv
rtl/dgv_dma_ctrl_if.sv
rtl/dgv_hazard_if.sv
rtl/dgv_fifo.sv
rtl/dgv_arb_rr.sv
rtl/dgv_rdma.sv
rtl/dgv_wdma.sv
