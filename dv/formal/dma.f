dgv_pkg.sv
dgv_axi_if.sv
dgv_rd_if.sv
dgv_wr_if.sv
dgv_dma_ctrl_if.sv
dgv_hazard_if.sv
dgv_fifo.sv
dgv_arb_rr.sv
dgv_rdma.sv
dgv_wdma.sv
dgv_dma_flat.sv
dgv_fifo_checker.sv
dgv_arb_rr_checker.sv
dgv_rdma_checker.sv
dgv_wdma_checker.sv
dgv_dma_formal.sv
