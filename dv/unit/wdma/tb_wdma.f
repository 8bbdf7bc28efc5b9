-f dv/unit/rdma/dma_rtl.f
rtl/dgv_fifo_checker.sv
rtl/dgv_arb_rr_checker.sv
rtl/dgv_wdma_checker.sv
rtl/dgv_wdma_cover.sv
rtl/dgv_wdma_props.sv
dv/unit/rdma/tb_dma_pkg.sv
dv/unit/rdma/tb_axi_mem.sv
dv/unit/rdma/tb_w_scoreboard.sv
dv/unit/rdma/tb_wr_client.sv
dv/unit/wdma/tb_wdma.sv
