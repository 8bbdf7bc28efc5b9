# Unbounded proof of the boundary-read hazard on the memory port of both DMAs,
# two clients each, by k-induction, and a cover run of a read after the B
# response of the write it overlaps
[tasks]
proof
cover

[options]
vcd_sim on
proof: mode prove
proof: depth 2
cover: mode cover
cover: depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D DMA_PROPS -f dma.f dgv_dma_props.sv dgv_dma_formal_bind.sv --top dgv_dma_formal
prep -top dgv_dma_formal

# Client, scheduler and AXI slave rules are the environment
chformal -assert2assume c:*.a_request_* c:*.a_flush_with_stop c:*.a_r_id_known c:*.a_r_last c:*.a_b_expected

# The memory-port rule, with the read DMA checker, the FIFO counts and the
# harness invariants as the lemmas that the induction step needs. The write
# DMA checker, the beat buffers, the arbiters and the R routing rules are
# proved by their own runs.
chformal -remove -assert c:u_dma.u_wdma.u_checker.* c:u_dma.u_wdma.g_client[*].u_beats.* %u c:*.i_reset_state %d
chformal -remove -assert c:*.u_checker.a_token_* c:*.u_checker.a_first_word %u c:*.u_arbiter.u_checker.* %u
chformal -remove -assert c:*.a_beat_source c:*.a_beat_delivered %u c:*.a_error_raised %u c:*.a_error_source %u c:*.a_data_copy %u
chformal -remove -cover c:* c:u_dma.u_dma_props.* %d
# The write DMA's own harness invariants serve the write DMA proofs
chformal -remove -assert c:i_write_open c:g_write_beats*.* %u c:g_buffer_reset*.i_buffer_settled %u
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
../../rtl/dgv_dma_props.sv
dgv_dma_formal.sv
dgv_dma_formal_bind.sv
