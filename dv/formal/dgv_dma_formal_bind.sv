// =============================================================================
// dgv_dma_formal_bind.sv  Memory-port hazard checker on the DMA pair
// =============================================================================

bind dgv_dma_flat dgv_dma_props u_dma_props (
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
