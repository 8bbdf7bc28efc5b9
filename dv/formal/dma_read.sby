# Unbounded proof of the read DMA checker beside the write DMA, two clients
# each, by k-induction, in two runs: the AR, slot and hazard rules, and the
# R routing and error rules, whose two-cycle history needs one more step.
# A cover run reaches its cover statements.
[tasks]
proof
routing
cover

[options]
vcd_sim on
proof: mode prove
proof: depth 2
routing: mode prove
routing: depth 3
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -f dma.f --top dgv_dma_formal
prep -top dgv_dma_formal

# Client, scheduler and AXI slave rules are the environment
chformal -assert2assume c:*.a_request_* c:*.a_flush_with_stop c:*.a_r_id_known c:*.a_r_last c:*.a_b_expected

# The write DMA and its FIFOs are proved by dma_write. The FIFOs' reset
# state stays, as a lemma for the harness invariants.
chformal -remove -assert c:u_dma.u_wdma.* c:*.i_reset_state %d
# The read FIFOs keep their handshake, count and pointer rules here, which the
# induction step needs, and their own proof covers the tracked word. The
# arbiter's own proof covers the arbiter.
chformal -remove -assert c:*.u_checker.a_token_* c:*.u_checker.a_first_word %u c:*.u_arbiter.u_checker.* %u
chformal -remove -cover c:* c:u_dma.u_rdma.u_checker.* %d

# The R routing and error rules apart from the rest
proof: chformal -remove -assert c:*.a_beat_source c:*.a_beat_delivered %u c:*.a_error_raised %u c:*.a_error_source %u c:*.a_data_copy %u
routing: chformal -remove -assert c:* c:*.a_beat_source c:*.a_beat_delivered %u c:*.a_error_raised %u c:*.a_error_source %u c:*.a_data_copy %u %d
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
dgv_dma_formal.sv
