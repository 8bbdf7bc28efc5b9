-f dv/unit/rdma/dma_rtl.f
syn/dgv_dma_flat.sv
