# Bounded proof of the read DMA checker beside the write DMA, two clients each,
# 16 cycles from reset, and a cover run of its cover statements
[tasks]
proof
cover

[options]
vcd_sim on
proof: mode bmc
proof: depth 16
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -f dma.f --top dgv_dma_formal
prep -top dgv_dma_formal

# Client, scheduler and AXI slave rules are the environment
chformal -assert2assume c:*.a_request_* c:*.a_flush_with_stop c:*.a_r_id_known c:*.a_r_last c:*.a_b_expected

# The other DMA's own properties are proved by dma_write
chformal -remove -assert c:u_dma.u_wdma.u_checker.*
# The FIFOs and arbiters inside keep only their handshake rules here, because
# their own proofs cover the rest
chformal -remove -assert c:*.u_pending.u_checker.* c:*.u_requests.u_checker.* %u c:*.u_beats.u_checker.* %u c:*.u_arbiter.u_checker.* %u c:*.a_push_full c:*.a_pop_empty %u %d
chformal -remove -cover c:* c:u_dma.u_rdma.u_checker.* %d
opt_clean

[files]
dma.f
../../rtl/dgv_pkg.sv
../../rtl/dgv_axi_if.sv
../../rtl/dgv_rd_if.sv
../../rtl/dgv_wr_if.sv
../../rtl/dgv_dma_ctrl_if.sv
../../rtl/dgv_hazard_if.sv
../../rtl/dgv_fifo.sv
../../rtl/dgv_arb_rr.sv
../../rtl/dgv_rdma.sv
../../rtl/dgv_wdma.sv
../../syn/dgv_dma_flat.sv
../../rtl/dgv_fifo_checker.sv
../../rtl/dgv_arb_rr_checker.sv
../../rtl/dgv_rdma_checker.sv
../../rtl/dgv_wdma_checker.sv
dgv_dma_formal.sv
