// =============================================================================
// tb_dma_props_bind.sv  Memory-port hazard checker in the read DMA testbench
// =============================================================================

bind tb_rdma dgv_dma_props u_dma_props (
    .clk    (clk),
    .rst_n  (rst_n),
    .awvalid(axi.awvalid),
    .awready(axi.awready),
    .awaddr (axi.awaddr),
    .awlen  (axi.awlen),
    .bvalid (axi.bvalid),
    .bready (axi.bready),
    .arvalid(axi.arvalid),
    .araddr (axi.araddr),
    .arlen  (axi.arlen)
);
