# The write DMA checker beside the read DMA, two clients each: its AW, table,
# response order, B routing and W stream rules and the response accounting
# unbounded by k-induction, the W stream and beat buffer rules together
# bounded at 12 cycles from reset, and a cover run of their cover statements
[tasks]
proof
stream
bursts
order
routing
response
cover

[options]
vcd_sim on
proof: mode prove
proof: depth 2
stream: mode bmc
stream: depth 12
bursts: mode prove
bursts: depth 2
order: mode prove
order: depth 2
routing: mode prove
routing: depth 3
response: mode prove
response: depth 2
cover: mode cover
cover: depth 12

[engines]
bursts: smtbmc yices
~bursts: smtbmc bitwuzla

[script]
proof: read_slang -D FORMAL -f dma.f --top dgv_dma_formal
stream: read_slang -D FORMAL -f dma.f --top dgv_dma_formal
bursts: read_slang -D FORMAL -f dma.f --top dgv_dma_formal
order: read_slang -D FORMAL -f dma.f --top dgv_dma_formal
routing: read_slang -D FORMAL -f dma.f --top dgv_dma_formal
response: read_slang -D FORMAL -D WDMA_PROPS -f dma.f dgv_wdma_props.sv --top dgv_dma_formal
cover: read_slang -D FORMAL -D WDMA_PROPS -f dma.f dgv_wdma_props.sv --top dgv_dma_formal
prep -top dgv_dma_formal

# Beat data only passes through, so the beat buffers' heads are cut from
# their storage. The order, routing and response rules need neither the read
# DMA nor the beat buffers beyond their checkers' settling, and the W stream
# rules do not need the read DMA.
~cover: cutpoint w:u_dma.u_wdma.g_client*.u_beats.pop_data
routing: cutpoint c:u_dma.u_rdma.* c:u_dma.u_rdma.u_checker.* %d c:u_dma.u_wdma.g_client*.u_beats.* %u
order: cutpoint c:u_dma.u_rdma.* c:u_dma.u_rdma.u_checker.* %d c:u_dma.u_wdma.g_client*.u_beats.* %u
response: cutpoint c:u_dma.u_rdma.* c:u_dma.u_rdma.u_checker.* %d c:u_dma.u_wdma.g_client*.u_beats.* %u
bursts: cutpoint c:u_dma.u_rdma.* c:u_dma.u_rdma.u_checker.* %d

# Client, scheduler and AXI slave rules are the environment
chformal -assert2assume c:*.a_request_* c:*.a_flush_with_stop c:*.a_r_id_known c:*.a_r_last c:*.a_b_expected

# The other DMA's own properties are proved by dma_read
chformal -remove -assert c:u_dma.u_rdma.* c:i_read_reset %u c:*.i_pending_range %u
# The write FIFOs keep their handshake, count and pointer rules, which the
# induction step needs, and their own proof covers the tracked word. The
# arbiter's own proof covers the arbiter.
chformal -remove -assert c:*.a_token_held c:*.a_token_slot %u c:*.a_token_order %u c:*.a_first_word %u c:*.u_arbiter.u_checker.* %u
chformal -remove -cover c:* c:u_dma.u_wdma.u_checker.* c:u_dma.u_wdma.u_props.* %u %d

# Responses in request order apart from the rest, with the write table
# invariants as their lemmas, and the B routing and error rules, whose
# two-cycle history needs a third induction step
proof: chformal -remove -assert c:*.a_done_expected c:*.a_token_open %u c:*.a_token_done %u c:*.a_client_open %u c:*.a_client_token %u c:*.a_done_delivered %u c:*.a_done_source %u c:*.a_error_raised %u c:*.a_error_source %u
stream: chformal -remove -assert c:*.a_done_expected c:*.a_token_open %u c:*.a_token_done %u c:*.a_client_open %u c:*.a_client_token %u c:*.a_done_delivered %u c:*.a_done_source %u c:*.a_error_raised %u c:*.a_error_source %u
bursts: chformal -remove -assert c:*.a_done_expected c:*.a_token_open %u c:*.a_token_done %u c:*.a_client_open %u c:*.a_client_token %u c:*.a_done_delivered %u c:*.a_done_source %u c:*.a_error_raised %u c:*.a_error_source %u
routing: chformal -remove -assert c:* c:u_dma.u_wdma.u_checker.a_done_delivered c:u_dma.u_wdma.u_checker.a_done_source %u c:u_dma.u_wdma.u_checker.a_error_raised %u c:u_dma.u_wdma.u_checker.a_error_source %u %d
order: chformal -remove -assert c:* c:*.a_done_expected c:*.a_token_open %u c:*.a_token_done %u c:*.a_client_open %u c:*.a_client_token %u c:*.i_client_reset %u c:*.a_table_entries %u c:*.a_table_open %u c:*.a_in_flight %u c:*.a_write_waiting %u c:*.i_checker_reset %u c:u_dma.u_wdma.g_client*.u_requests.u_checker.* %u c:i_settled %u c:i_write_reset %u c:*.i_buffer_settled %u %d

# The AW and table rules apart from the W stream and beat buffer rules, which
# keep the AW and waiting write's ranges as lemmas. The W stream rules also
# close apart from the beat buffer accounting (a_beat_count, i_write_beats)
# and a_w_no_gap, which rests on it and stays bounded.
proof: chformal -remove -assert c:*.a_w_* c:*.a_beat_count %u c:*.a_idle %u c:g_write_beats*.* %u c:i_write_open %u
stream: chformal -remove -assert c:*.a_aw_stable c:*.a_aw_fields %u c:*.a_aw_page %u c:*.a_move_clear %u c:*.a_aw_read_exclusive %u c:*.a_table_range %u c:*.a_request_range %u
bursts: chformal -remove -assert c:*.a_aw_stable c:*.a_aw_fields %u c:*.a_aw_page %u c:*.a_move_clear %u c:*.a_aw_read_exclusive %u c:*.a_table_range %u c:*.a_request_range %u
bursts: chformal -remove -assert c:*.a_beat_count c:*.i_write_beats %u c:*.a_w_no_gap %u

# The response accounting likewise
response: chformal -remove -assert c:* c:u_dma.u_wdma.u_props.* c:i_write_props_settled %u c:*.a_table_entries %u c:*.a_table_open %u c:*.a_in_flight %u c:*.a_write_waiting %u c:*.i_checker_reset %u c:i_settled %u c:i_write_reset %u c:*.i_buffer_settled %u %d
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
