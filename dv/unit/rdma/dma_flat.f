-f dv/unit/rdma/dma_rtl.f
rtl/dgv_dma_flat.sv
