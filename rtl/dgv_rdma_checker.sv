// =============================================================================
// dgv_rdma_checker.sv
// Assertions of the read DMA
// =============================================================================

// Every property carries its own clock and disable condition, and implications
// are written with the -> operator and $past, because the prover's front end
// takes neither default clocking nor sequence operators.
module dgv_rdma_checker
  import dgv_pkg::*;
#(
    parameter int NumClients = 2,
    parameter int Slots = 16
) (
    input logic                                      clk,
    input logic                                      rst_n,
          dgv_rd_if.dma                              client       [NumClients],
          dgv_axi_if.read_master                     axi,
          dgv_dma_ctrl_if.dma                        ctrl,
          dgv_hazard_if.reader                       hazard,
    input logic                                      ar_load,
    input logic                  [   NumClients-1:0] grant,
    input logic                  [   NumClients-1:0] head_hold,
    input logic                  [   NumClients-1:0] queue_push,
    input logic                  [   NumClients-1:0] queue_pop,
    input logic                  [   NumClients-1:0] head_valid,
    input logic                  [   NumClients-1:0] spare_valid,
    input dma_read_request_t     [   NumClients-1:0] queue_request,
    input dma_read_request_t     [   NumClients-1:0] queue_head,
    input dma_read_request_t     [   NumClients-1:0] queue_spare,
    input logic                  [        Slots-1:0] slot_busy,
    input logic                                      r_valid,
    input logic                                      r_last,
    input logic                  [$clog2(Slots)-1:0] r_id
);

  localparam int WriteSlots = hazard.WriteSlots;
  localparam int PageShift = hazard.PageShift;
  localparam int BeatShift = hazard.BeatShift;
  localparam int BeatIndexWidth = hazard.BeatIndexWidth;
  localparam int PageBeats = 1 << BeatIndexWidth;

  // Attempts start once every sampled value is from out of reset, because the
  // reset input may change at the same clock edge as the sampling
  logic settled;
  logic checking;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  assign checking = rst_n && settled;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_reset_arvalid :
  assert property (@(posedge clk) !rst_n -> !axi.arvalid)
  else $error("arvalid high in reset");

  a_reset_rready :
  assert property (@(posedge clk) !rst_n -> !axi.rready)
  else $error("rready high in reset");

  a_rready_high :
  assert property (@(posedge clk) disable iff (!checking) axi.rready)
  else $error("rready low out of reset");

  // ---------------------------------------------------------------------------
  // Client requests
  // ---------------------------------------------------------------------------
  // Flush comes only with stop
  a_flush_with_stop :
  assert property (@(posedge clk) disable iff (!checking) ctrl.flush -> ctrl.stop)
  else $error("flush raised without stop");

  for (genvar index = 0; index < NumClients; index++) begin : g_client
    logic [BeatIndexWidth:0] end_beat;

    assign end_beat = {1'b0, client[index].req_addr[PageShift-1:BeatShift]}
        + (BeatIndexWidth + 1)'(client[index].req_beats);

    a_request_aligned :
    assert property (@(posedge clk) disable iff (!checking)
        client[index].req_valid -> client[index].req_addr[BeatShift-1:0] == '0)
    else $error("client %0d request address %h not 16-byte aligned", index, client[index].req_addr);

    a_request_beats :
    assert property (@(posedge clk) disable iff (!checking)
        client[index].req_valid -> client[index].req_beats inside {[1 : MaxBurstBeats]})
    else $error("client %0d request of %0d beats", index, client[index].req_beats);

    a_request_page :
    assert property (@(posedge clk) disable iff (!checking)
        client[index].req_valid -> end_beat <= (BeatIndexWidth + 1)'(PageBeats))
    else $error("client %0d request at %h crosses 4 KB", index, client[index].req_addr);

    // A flushed client withdraws a request that stop held off
    a_request_stable :
    assert property (@(posedge clk) disable iff (!checking || ctrl.stop) $past(
        checking && !ctrl.stop && client[index].req_valid && !client[index].req_ready
    ) -> client[index].req_valid && client[index].req_addr == $past(
        client[index].req_addr
    ) && client[index].req_beats == $past(
        client[index].req_beats
    ) && client[index].req_tag == $past(
        client[index].req_tag
    ))
    else $error("client %0d request changed before it was taken", index);

    a_stop_holds_clients :
    assert property (@(posedge clk) disable iff (!checking) ctrl.stop -> !client[index].req_ready)
    else $error("client %0d request taken during stop", index);
  end

  // ---------------------------------------------------------------------------
  // Head and spare registers
  // ---------------------------------------------------------------------------
  // The simulator samples a checker's own nets late inside $past, so the
  // load and fill conditions are written out in every property
  for (genvar index = 0; index < NumClients; index++) begin : g_queue
    a_spare_behind_head :
    assert property (@(posedge clk) disable iff (!checking) spare_valid[index] -> head_valid[index])
    else $error("client %0d spare register full with an empty head", index);

    a_push_room :
    assert property (@(posedge clk) disable iff (!checking)
        queue_push[index] -> !spare_valid[index])
    else $error("client %0d request taken with its queue full", index);

    a_pop_head :
    assert property (@(posedge clk) disable iff (!checking) queue_pop[index] -> head_valid[index])
    else $error("client %0d issued with an empty head", index);

    // An issued head with a request behind it or arriving is replaced in the
    // next cycle, so one client can issue in every cycle
    a_head_fill :
    assert property (@(posedge clk) disable iff (!checking) $past(
        checking && !ctrl.flush && (!head_valid[index] || queue_pop[index]) && (spare_valid[index] || queue_push[index])
    ) -> head_valid[index] && queue_head[index] == $past(
        spare_valid[index] ? queue_spare[index] : queue_request[index]
    ))
    else $error("client %0d head not refilled with its oldest request", index);

    a_head_kept :
    assert property (@(posedge clk) disable iff (!checking) $past(
        checking && !ctrl.flush && head_valid[index] && !queue_pop[index]
    ) -> head_valid[index] && queue_head[index] == $past(
        queue_head[index]
    ))
    else $error("client %0d head changed before it issued", index);

    a_head_drained :
    assert property (@(posedge clk) disable iff (!checking) $past(
        checking && !ctrl.flush && (!head_valid[index] || queue_pop[index]) && !(spare_valid[index] || queue_push[index])
    ) -> !head_valid[index])
    else $error("client %0d head valid with no request to fill it", index);

    a_spare_fill :
    assert property (@(posedge clk) disable iff (!checking) $past(
        checking && !ctrl.flush && head_valid[index] && !queue_pop[index] && (spare_valid[index] || queue_push[index])
    ) -> spare_valid[index] && queue_spare[index] == $past(
        spare_valid[index] ? queue_spare[index] : queue_request[index]
    ))
    else $error("client %0d spare register lost or changed its request", index);

    a_spare_drained :
    assert property (@(posedge clk) disable iff (!checking) $past(
        checking && !ctrl.flush && ((!head_valid[index] || queue_pop[index]) || !(spare_valid[index] || queue_push[index]))
    ) -> !spare_valid[index])
    else $error("client %0d spare register kept a request that moved to the head", index);

    a_flush_clears :
    assert property (@(posedge clk) disable iff (!checking) $past(
        checking && ctrl.flush
    ) -> !head_valid[index] && !spare_valid[index])
    else $error("client %0d queue kept a request over a flush", index);
  end

  // ---------------------------------------------------------------------------
  // AR channel
  // ---------------------------------------------------------------------------
  logic [BeatIndexWidth:0] ar_end_beat;

  assign ar_end_beat = {1'b0, axi.araddr[PageShift-1:BeatShift]}
      + (BeatIndexWidth + 1)'(axi.arlen) + 1'b1;

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!checking) $past(
      checking && axi.arvalid && !axi.arready
  ) -> axi.arvalid && axi.arid == $past(
      axi.arid
  ) && axi.araddr == $past(
      axi.araddr
  ) && axi.arlen == $past(
      axi.arlen
  ))
  else $error("AR payload changed or valid dropped before arready");

  a_ar_fields :
  assert property (@(posedge clk) disable iff (!checking) axi.arvalid
      -> axi.araddr[BeatShift-1:0] == '0 && int'(axi.arlen) < MaxBurstBeats
      && axi.arsize == 3'(BeatShift) && axi.arburst == 2'b01 && axi.arcache == 4'b0011
      && axi.arprot == 3'b000 && !axi.arlock)
  else $error("illegal AR fields: addr %h len %0d", axi.araddr, axi.arlen);

  a_ar_page :
  assert property (@(posedge clk) disable iff (!checking)
      axi.arvalid -> ar_end_beat <= (BeatIndexWidth + 1)'(PageBeats))
  else $error("AR at %h len %0d crosses 4 KB", axi.araddr, axi.arlen);

  // A new AR was loaded in the previous cycle
  a_stop_blocks_ar :
  assert property (@(posedge clk) disable iff (!checking) axi.arvalid && !$past(
      axi.arvalid && !axi.arready
  ) -> !$past(
      ctrl.stop
  ))
  else $error("AR loaded while stop was high");

  // ---------------------------------------------------------------------------
  // Bursts in flight
  // ---------------------------------------------------------------------------
  logic [BeatIndexWidth-1:0] ar_first;
  logic [BeatIndexWidth-1:0] ar_last;

  assign ar_first = axi.araddr[PageShift-1:BeatShift];
  assign ar_last  = ar_first + BeatIndexWidth'(axi.arlen);

  logic [Slots-1:0]      outstanding;
  logic [Slots-1:0][4:0] burst_len;
  logic [Slots-1:0][4:0] burst_beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      if (axi.arvalid && axi.arready) begin
        outstanding[axi.arid] <= 1'b1;
        burst_len[axi.arid]   <= 5'(axi.arlen) + 5'd1;
        burst_beats[axi.arid] <= '0;
      end
      if (axi.rvalid && axi.rready) begin
        burst_beats[axi.rid] <= burst_beats[axi.rid] + 5'd1;
        if (axi.rlast) begin
          outstanding[axi.rid] <= 1'b0;
        end
      end
    end
  end

  a_ar_id_free :
  assert property (@(posedge clk) disable iff (!checking) axi.arvalid -> !outstanding[axi.arid])
  else $error("AR ID %0d reused while its burst is outstanding", axi.arid);

  a_r_id_known :
  assert property (@(posedge clk) disable iff (!checking) axi.rvalid -> outstanding[axi.rid])
  else $error("R beat for ID %0d with no burst outstanding", axi.rid);

  a_r_last :
  assert property (@(posedge clk) disable iff (!checking)
      axi.rvalid -> axi.rlast == (burst_beats[axi.rid] + 5'd1 == burst_len[axi.rid]))
  else
    $error("rlast of ID %0d at beat %0d of %0d", axi.rid, burst_beats[axi.rid], burst_len[axi.rid]);

  // The AR register keeps its slot and shows its range to the write DMA until
  // arready, which k-induction needs
  a_ar_held_slot :
  assert property (@(posedge clk) disable iff (!checking) axi.arvalid
      -> slot_busy[axi.arid] && hazard.read_valid
      && hazard.read_page == axi.araddr[AddrWidth-1:PageShift]
      && hazard.read_first == ar_first && hazard.read_last == ar_last)
  else $error("AR slot %0d free, or its range not shown to the write DMA", axi.arid);

  // The last beat in the R register frees a slot that is still busy and that
  // no AR holds
  a_release_busy :
  assert property (@(posedge clk) disable iff (!checking) r_valid && r_last
      -> slot_busy[r_id] && !outstanding[r_id] && !(axi.arvalid && axi.arid == r_id))
  else $error("last beat of ID %0d frees a slot that is not busy", r_id);

  a_slots_match :
  assert property (@(posedge clk) disable iff (!checking) ((outstanding | slot_busy) & ~slot_busy) == '0)
  else $error("a burst is outstanding on a slot the DMA marks free");

  // ---------------------------------------------------------------------------
  // Boundary-read hazard
  // ---------------------------------------------------------------------------
  // No read goes out while it overlaps a write whose AW is up and whose B has
  // not come back.
  logic [WriteSlots-1:0] ar_overlap;

  for (genvar slot = 0; slot < WriteSlots; slot++) begin : g_hazard
    assign ar_overlap[slot] = hazard.write_valid[slot] && hazard.write_issued[slot]
        && (hazard.write_page[slot] == axi.araddr[AddrWidth-1:PageShift])
        && (ar_first <= hazard.write_last[slot])
        && (hazard.write_first[slot] <= ar_last);
  end

  a_read_after_write :
  assert property (@(posedge clk) disable iff (!checking) axi.arvalid -> ar_overlap == '0)
  else
    $error("read at %h len %0d issued while it overlaps a write in flight", axi.araddr, axi.arlen);

  // Every head that overlaps a write in the table is held, also in the cycle
  // after the write entered the table together with the head's own load
  for (genvar index = 0; index < NumClients; index++) begin : g_head_hazard
    logic [WriteSlots-1:0] head_overlap;

    for (genvar slot = 0; slot < WriteSlots; slot++) begin : g_slot
      assign head_overlap[slot] = hazard.write_valid[slot]
          && (hazard.write_page[slot] == queue_head[index].page)
          && (queue_head[index].first <= hazard.write_last[slot])
          && (hazard.write_first[slot] <= queue_head[index].last);
    end

    a_head_held :
    assert property (@(posedge clk) disable iff (!checking)
        head_valid[index] && (head_overlap != '0) -> head_hold[index])
    else $error("client %0d head overlaps a write in the table but is not held", index);

    c_head_meets_new_write :
    cover property (@(posedge clk) disable iff (!checking) $past(
        checking && !ctrl.flush && (!head_valid[index] || queue_pop[index]) && (spare_valid[index] || queue_push[index])
    ) && (head_overlap & ~$past(
        hazard.write_valid
    )) != '0);
  end

  // A held head stops its own client only
  a_hold_respected :
  assert property (@(posedge clk) disable iff (!checking) ar_load -> (grant & head_hold) == '0)
  else $error("AR loaded from a client whose head the hazard check holds");

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!checking)
      ar_load -> grant != '0 && (grant & (grant - 1'b1)) == '0)
  else $error("AR loaded without exactly one client granted");

  // A client held in the cycle before
  logic [NumClients-1:0] held_before;

  always_ff @(posedge clk) begin
    held_before <= head_hold;
  end

  c_hold_then_load :
  cover property (@(posedge clk) disable iff (!checking) ar_load && (held_before & grant) != '0);

  c_ar_backpressure :
  cover property (@(posedge clk) disable iff (!checking) $past(
      axi.arvalid && !axi.arready
  ) && axi.arvalid && axi.arready);

  // ---------------------------------------------------------------------------
  // R routing, error and idle
  // ---------------------------------------------------------------------------
  logic [NumClients-1:0] data_valid;

  for (genvar index = 0; index < NumClients; index++) begin : g_data
    assign data_valid[index] = client[index].data_valid;

    a_data_copy :
    assert property (@(posedge clk) disable iff (!checking)
        client[index].data_valid -> client[index].data == $past(
        axi.rdata, 2
    ) && client[index].data_last == $past(
        axi.rlast, 2
    ))
    else $error("client %0d beat differs from the R beat two cycles earlier", index);
  end

  a_data_onehot :
  assert property (@(posedge clk) disable iff (!checking) (data_valid & (data_valid - 1'b1)) == '0)
  else $error("one R beat delivered to several clients");

  // Two-cycle properties also require the middle cycle out of reset, because
  // simulators differ in when they evaluate the disable condition
  a_beat_delivered :
  assert property (@(posedge clk) disable iff (!checking) $past(
      checking && axi.rvalid && axi.rready, 2
  ) && $past(
      checking
  ) -> data_valid != '0)
  else $error("R beat not delivered to a client");

  a_beat_source :
  assert property (@(posedge clk) disable iff (!checking) data_valid != '0 -> $past(
      axi.rvalid && axi.rready, 2
  ))
  else $error("client beat without an R beat");

  a_error_raised :
  assert property (@(posedge clk) disable iff (!checking) $past(
      checking && axi.rvalid && axi.rready && axi.rresp[1], 2
  ) && $past(
      checking
  ) -> ctrl.error)
  else $error("error response on R not reported");

  a_error_source :
  assert property (@(posedge clk) disable iff (!checking) ctrl.error -> $past(
      axi.rvalid && axi.rready && axi.rresp[1], 2
  ))
  else $error("error reported without an error response");

  a_idle :
  assert property (@(posedge clk) disable iff (!checking)
      ctrl.idle -> outstanding == '0 && !axi.arvalid && data_valid == '0)
  else $error("idle while a burst is outstanding");

endmodule

bind dgv_rdma dgv_rdma_checker #(
    .NumClients(NumClients),
    .Slots(Slots)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .client       (client),
    .axi          (axi),
    .ctrl         (ctrl),
    .hazard       (hazard),
    .ar_load      (ar_load),
    .grant        (grant),
    .head_hold    (head_hold),
    .queue_push   (queue_push),
    .queue_pop    (queue_pop),
    .head_valid   (head_valid),
    .spare_valid  (spare_valid),
    .queue_request(queue_request),
    .queue_head   (queue_head),
    .queue_spare  (queue_spare),
    .slot_busy    (slot_busy),
    .r_valid      (r_valid_q),
    .r_last       (r_last_q),
    .r_id         (r_id_q)
);
