# Bounded proofs of the write DMA checker and of the response accounting,
# beside the read DMA with two clients each, 12 and 16 cycles from reset, and
# a cover run of their cover statements
[tasks]
proof
response
cover

[options]
vcd_sim on
proof: mode bmc
proof: depth 12
response: mode bmc
response: depth 16
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
proof: read_slang -D FORMAL -f dma.f --top dgv_dma_formal
response: read_slang -D FORMAL -f dma.f dgv_wdma_props.sv --top dgv_dma_formal
cover: read_slang -D FORMAL -f dma.f dgv_wdma_props.sv --top dgv_dma_formal
prep -top dgv_dma_formal

# Client, scheduler and AXI slave rules are the environment
chformal -assert2assume c:*.a_request_* c:*.a_flush_with_stop c:*.a_r_id_known c:*.a_r_last c:*.a_b_expected

# The other DMA's own properties are proved by dma_read
chformal -remove -assert c:u_dma.u_rdma.u_checker.*
# The FIFOs and arbiters inside keep only their handshake rules here, because
# their own proofs cover the rest
chformal -remove -assert c:*.u_pending.u_checker.* c:*.u_requests.u_checker.* %u c:*.u_beats.u_checker.* %u c:*.u_arbiter.u_checker.* %u c:*.a_push_full c:*.a_pop_empty %u %d
chformal -remove -cover c:* c:u_dma.u_wdma.u_checker.* c:u_dma.u_wdma.u_props.* %u %d
# The harness invariants serve the unbounded proofs only
chformal -remove -assert c:i_* c:*.i_* %u

# The response accounting alone, because the checker's own rules are proved
# by the proof task
response: chformal -remove -assert c:* c:u_dma.u_wdma.u_props.* %d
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
../../rtl/dgv_wdma_props.sv
dgv_dma_formal.sv
