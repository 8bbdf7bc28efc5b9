// =============================================================================
// dgv_wdma_checker.sv
// Assertions of the write DMA
// =============================================================================

// Every property carries its own clock and disable condition, and implications
// are written with the -> operator and $past, because the prover's front end
// takes neither default clocking nor sequence operators. The queue-based
// checks run in simulation only, and tracked-request properties stand in for
// them in the proofs.
module dgv_wdma_checker
  import dgv_pkg::*;
#(
    parameter int NumClients = 2,
    parameter int Slots = 16,
    parameter int RequestDepth = 4,
    parameter int TagWidth = 8,
    localparam int SlotWidth = $clog2(Slots),
    localparam int ClientWidth = (NumClients > 1) ? $clog2(NumClients) : 1,
    localparam int LenWidth = $clog2(MaxBurstBeats)
) (
    input logic                                         clk,
    input logic                                         rst_n,
          dgv_wr_if.dma                                 client        [NumClients],
          dgv_axi_if.write_master                       axi,
          dgv_dma_ctrl_if.dma                           ctrl,
          dgv_hazard_if.writer                          hazard,
    input logic                                         select,
    input logic                                         p_move,
    input logic                                         read_overlap,
    input logic               [         NumClients-1:0] grant,
    input dma_write_request_t [         NumClients-1:0] request_head,
    input logic               [            SlotWidth:0] head,
    input logic               [            SlotWidth:0] tail,
    input logic                                         p_valid,
    input logic               [          SlotWidth-1:0] p_slot,
    input logic               [       DmaPageWidth-1:0] p_page,
    input logic               [  DmaBeatIndexWidth-1:0] p_first,
    input logic               [  DmaBeatIndexWidth-1:0] p_last,
    input logic               [           LenWidth-1:0] p_len,
    input logic                                         b_valid,
    input logic               [            SlotWidth:0] w_next,
    input logic                                         w_active,
    input logic               [         NumClients-1:0] w_select,
    input logic               [           LenWidth-1:0] w_len,
    input logic               [           LenWidth-1:0] w_beat_index,
    input logic               [        ClientWidth-1:0] table_client  [Slots],
    input logic               [           LenWidth-1:0] table_len     [Slots],
    input logic               [           TagWidth-1:0] table_tag     [Slots]
);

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
  a_reset_valid :
  assert property (@(posedge clk) !rst_n -> !axi.awvalid && !axi.wvalid && !axi.bready)
  else $error("AXI valid or ready high in reset");

  a_bready_high :
  assert property (@(posedge clk) disable iff (!checking) axi.bready)
  else $error("bready low out of reset");

  // ---------------------------------------------------------------------------
  // Client requests, beats and responses
  // ---------------------------------------------------------------------------
  // Flush comes only with stop
  // ---------------------------------------------------------------------------
  // Tracked requests and bursts
  // ---------------------------------------------------------------------------
  // One request of each client and one AW burst are followed at a time. The
  // prover picks them freely. The simulation follows each one that starts
  // while none is followed.
`ifdef FORMAL
  (* anyseq *) logic [NumClients:0] pick;
`else
  logic [NumClients:0] pick;

  assign pick = '1;
`endif

  // A flush with an empty write table drops every request still buffered
  logic dropped;

  assign dropped = ctrl.flush && (hazard.write_valid == '0);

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
    assert property (@(posedge clk) disable iff (!checking || ctrl.stop)
        $past(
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

    // Responses in request order, one for each request
    logic                accept;
    logic                done;
    int                  open;
    logic                tracking;
    logic [TagWidth-1:0] token_tag;
    int                  ahead;

    assign accept = client[index].req_valid && client[index].req_ready;
    assign done   = client[index].done_valid;

    always_ff @(posedge clk) begin
      if (!rst_n || dropped) begin
        open     <= 0;
        tracking <= 1'b0;
      end else begin
        open <= open + int'(accept) - int'(done);
        if (tracking && done && (ahead == 0)) begin
          tracking <= 1'b0;
        end else if (!tracking && accept && pick[index]) begin
          tracking  <= 1'b1;
          token_tag <= client[index].req_tag;
          ahead     <= open - int'(done);
        end else if (tracking && done) begin
          ahead <= ahead - 1;
        end
      end
    end

    a_done_expected :
    assert property (@(posedge clk) disable iff (!checking) done -> open > 0)
    else $error("client %0d response with no request open", index);

    a_token_open :
    assert property (@(posedge clk) disable iff (!checking)
        tracking -> ahead >= 0 && ahead < open)
    else $error("client %0d tracked request lost", index);

    a_token_done :
    assert property (@(posedge clk) disable iff (!checking)
        tracking && done && (ahead == 0) -> client[index].done_tag == token_tag)
    else
      $error(
          "client %0d response tag %h where the tracked request %h is next",
          index,
          client[index].done_tag,
          token_tag
      );

    c_token_done :
    cover property (@(posedge clk) disable iff (!checking)
        tracking && done && (ahead == 1));

`ifndef FORMAL
    // Beats per request and responses in request order. Beats may run ahead
    // of their request, so burst lengths and requests are paired in order.
    int                  request_beats[$];
    logic [TagWidth-1:0] request_tags [$];
    int                  burst_beats  [$];
    int                  beats_seen;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        request_beats.delete();
        request_tags.delete();
        burst_beats.delete();
        beats_seen <= 0;
      end else begin
        if (client[index].req_valid && client[index].req_ready) begin
          request_beats.push_back(int'(client[index].req_beats));
          request_tags.push_back(client[index].req_tag);
        end
        if (client[index].data_valid && client[index].data_ready) begin
          if (client[index].data_last) begin
            burst_beats.push_back(beats_seen + 1);
            beats_seen <= 0;
          end else begin
            beats_seen <= beats_seen + 1;
          end
        end
        if (request_beats.size() > 0 && burst_beats.size() > 0) begin
          a_data_last :
          assert (burst_beats[0] == request_beats[0])
          else
            $error(
                "client %0d sent %0d beats for a %0d-beat request",
                index,
                burst_beats[0],
                request_beats[0]
            );
          void'(request_beats.pop_front());
          void'(burst_beats.pop_front());
        end
        if (client[index].done_valid) begin
          a_done_order :
          assert (request_tags.size() > 0 && client[index].done_tag == request_tags[0])
          else
            $error(
                "client %0d response tag %h out of request order", index, client[index].done_tag
            );
          if (request_tags.size() > 0) begin
            void'(request_tags.pop_front());
          end
        end

        // Requests and beats that were never paired, and the responses still
        // awaited, go with a flush
        if (dropped) begin
          request_beats.delete();
          request_tags.delete();
          burst_beats.delete();
          beats_seen <= 0;
        end
      end
    end
`endif
  end

  // ---------------------------------------------------------------------------
  // AW channel
  // ---------------------------------------------------------------------------
  logic [BeatIndexWidth:0] aw_end_beat;
  logic                    aw_new;

  logic                    aw_waiting;

  assign aw_end_beat = {1'b0, axi.awaddr[PageShift-1:BeatShift]}
      + (BeatIndexWidth + 1)'(axi.awlen) + 1'b1;

  // An AW valid that was not up and waiting in the previous cycle is new
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_waiting <= 1'b0;
    end else begin
      aw_waiting <= axi.awvalid && !axi.awready;
    end
  end

  assign aw_new = axi.awvalid && !aw_waiting;

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!checking)
      $past(checking && axi.awvalid && !axi.awready) -> axi.awvalid && axi.awaddr == $past(
      axi.awaddr
  ) && axi.awlen == $past(
      axi.awlen
  ))
  else $error("AW payload changed or valid dropped before awready");

  a_aw_fields :
  assert property (@(posedge clk) disable iff (!checking) axi.awvalid
      -> axi.awaddr[BeatShift-1:0] == '0 && int'(axi.awlen) < MaxBurstBeats
      && axi.awid == '0 && axi.awsize == 3'(BeatShift) && axi.awburst == 2'b01
      && axi.awcache == 4'b0011 && axi.awprot == 3'b000 && !axi.awlock)
  else $error("illegal AW fields: addr %h len %0d", axi.awaddr, axi.awlen);

  a_aw_page :
  assert property (@(posedge clk) disable iff (!checking)
      axi.awvalid -> aw_end_beat <= (BeatIndexWidth + 1)'(PageBeats))
  else $error("AW at %h len %0d crosses 4 KB", axi.awaddr, axi.awlen);

  a_stop_blocks_select :
  assert property (@(posedge clk) disable iff (!checking) select -> !ctrl.stop)
  else $error("write chosen for AW while stop was high");

  // ---------------------------------------------------------------------------
  // Issue check against the read DMA
  // ---------------------------------------------------------------------------
  logic [BeatIndexWidth-1:0] aw_first;
  logic [BeatIndexWidth-1:0] aw_last;
  logic                      aw_read_overlap;

  assign aw_first = axi.awaddr[PageShift-1:BeatShift];
  assign aw_last = aw_first + BeatIndexWidth'(axi.awlen);
  assign aw_read_overlap = hazard.read_valid
      && (hazard.read_page == axi.awaddr[AddrWidth-1:PageShift])
      && (aw_first <= hazard.read_last) && (hazard.read_first <= aw_last);

  a_move_clear :
  assert property (@(posedge clk) disable iff (!checking) p_move -> !read_overlap)
  else $error("write moved to AW over a pending read of its range");

  c_write_waits :
  cover property (@(posedge clk) disable iff (!checking) $past(read_overlap) && p_move);

  a_aw_read_exclusive :
  assert property (@(posedge clk) disable iff (!checking) axi.awvalid -> !aw_read_overlap)
  else $error("AW at %h up while an overlapping read waits on AR", axi.awaddr);

  a_table_issued :
  assert property (@(posedge clk) disable iff (!checking)
      (hazard.write_issued & ~hazard.write_valid) == '0)
  else $error("write table entry issued but not valid");

  // ---------------------------------------------------------------------------
  // W channel
  // ---------------------------------------------------------------------------
  logic w_beat;
  logic w_end;
  int   in_flight;
  int   aw_open;
  logic w_tracking;
  int   w_ahead;
  int   w_token_beats;
  int   w_token_seen;

  assign w_beat = axi.wvalid && axi.wready;
  assign w_end  = w_beat && axi.wlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= 0;
    end else begin
      in_flight <= in_flight + int'(axi.awvalid && axi.awready) - int'(axi.bvalid && axi.bready);
    end
  end

  // Bursts in AW order, and the beats of the tracked one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open    <= 0;
      w_tracking <= 1'b0;
    end else begin
      aw_open <= aw_open + int'(aw_new) - int'(w_end);
      if (w_tracking && w_end && (w_ahead == 0)) begin
        w_tracking <= 1'b0;
      end else if (!w_tracking && aw_new && pick[NumClients]) begin
        w_tracking    <= 1'b1;
        w_token_beats <= int'(axi.awlen) + 1;
        w_token_seen  <= 0;
        w_ahead       <= aw_open - int'(w_end);
      end else if (w_tracking && w_end) begin
        w_ahead <= w_ahead - 1;
      end else if (w_tracking && w_beat && (w_ahead == 0)) begin
        w_token_seen <= w_token_seen + 1;
      end
    end
  end

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!checking) w_beat -> aw_open + int'(aw_new) > 0)
  else $error("W beat with no AW raised before it");

  a_w_token_last :
  assert property (@(posedge clk) disable iff (!checking)
      w_tracking && w_beat && (w_ahead == 0) -> axi.wlast == (w_token_seen + 1 == w_token_beats))
  else $error("wlast at beat %0d of the tracked %0d-beat burst", w_token_seen + 1, w_token_beats);

  a_w_token_open :
  assert property (@(posedge clk) disable iff (!checking)
      w_tracking -> w_ahead >= 0 && w_ahead < aw_open && w_token_seen < w_token_beats)
  else $error("tracked W burst lost");

  c_w_token_last :
  cover property (@(posedge clk) disable iff (!checking)
      w_tracking && w_end && (w_ahead == 0) && (w_token_beats > 1));

`ifndef FORMAL
  int aw_beats[$];
  int w_beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_beats.delete();
      w_beats <= 0;
    end else begin
      if (aw_new) begin
        aw_beats.push_back(int'(axi.awlen) + 1);
      end
      if (axi.wvalid && axi.wready) begin
        if (aw_beats.size() > 0) begin
          a_wlast :
          assert (axi.wlast == (w_beats + 1 == aw_beats[0]))
          else $error("wlast at beat %0d of a %0d-beat burst", w_beats + 1, aw_beats[0]);
        end
        if (axi.wlast) begin
          w_beats <= 0;
          if (aw_beats.size() > 0) begin
            void'(aw_beats.pop_front());
          end
        end else begin
          w_beats <= w_beats + 1;
        end
      end
    end
  end
`endif

  a_w_stable :
  assert property (@(posedge clk) disable iff (!checking)
      $past(checking && axi.wvalid && !axi.wready) -> axi.wvalid && axi.wdata == $past(
      axi.wdata
  ) && axi.wstrb == $past(
      axi.wstrb
  ) && axi.wlast == $past(
      axi.wlast
  ))
  else $error("W payload changed or valid dropped before wready");

  a_w_no_gap :
  assert property (@(posedge clk) disable iff (!checking)
      $past(checking && axi.wvalid && axi.wready && !axi.wlast) -> axi.wvalid)
  else $error("W burst stalled for data");

  a_in_flight :
  assert property (@(posedge clk) disable iff (!checking) in_flight >= 0 && in_flight <= Slots)
  else $error("%0d writes in flight", in_flight);

  a_b_expected :
  assert property (@(posedge clk) disable iff (!checking) axi.bvalid -> in_flight > 0)
  else $error("B response with no write in flight");

  // ---------------------------------------------------------------------------
  // Responses, error and idle
  // ---------------------------------------------------------------------------
  logic [NumClients-1:0] done_valid;

  for (genvar index = 0; index < NumClients; index++) begin : g_done
    assign done_valid[index] = client[index].done_valid;
  end

  a_done_onehot :
  assert property (@(posedge clk) disable iff (!checking) (done_valid & (done_valid - 1'b1)) == '0)
  else $error("one B response routed to several clients");

  // Two-cycle properties also require the middle cycle out of reset, because
  // simulators differ in when they evaluate the disable condition
  a_done_delivered :
  assert property (@(posedge clk) disable iff (!checking)
      $past(checking && axi.bvalid && axi.bready, 2) && $past(checking) -> done_valid != '0)
  else $error("B response not routed to a client");

  a_done_source :
  assert property (@(posedge clk) disable iff (!checking)
      done_valid != '0 -> $past(axi.bvalid && axi.bready, 2))
  else $error("response to a client without a B response");

  a_error_raised :
  assert property (@(posedge clk) disable iff (!checking)
      $past(checking && axi.bvalid && axi.bready && axi.bresp[1], 2) && $past(checking) -> ctrl.error)
  else $error("error response on B not reported");

  a_error_source :
  assert property (@(posedge clk) disable iff (!checking)
      ctrl.error -> $past(axi.bvalid && axi.bready && axi.bresp[1], 2))
  else $error("error reported without an error response");

  a_idle :
  assert property (@(posedge clk) disable iff (!checking)
      ctrl.idle -> in_flight == 0 && !axi.awvalid && !axi.wvalid && hazard.write_valid == '0)
  else $error("idle while a write is outstanding");

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  // The rules below tie the counts and tracked items above to the write
  // table, the W stream and the client buffers. They hold in every reachable
  // state, and the unbounded proofs take them as the lemmas that rule out
  // unreachable start states of the induction step.
  localparam int PageBeatsWidth = BeatIndexWidth + 1;

  logic [  SlotWidth:0] entries;
  logic [  SlotWidth:0] started;
  logic [  SlotWidth:0] unstarted;
  logic [    Slots-1:0] entry_mask;
  logic [    Slots-1:0] unstarted_mask;
  logic [    Slots-1:0] waiting_mask;
  logic [SlotWidth-1:0] aw_slot;
  logic [SlotWidth-1:0] aw_position;
  logic                 w_last_held;
  int                   w_unissued;

  assign entries      = tail - head;
  assign started      = w_next - head;
  assign unstarted    = tail - w_next;
  assign waiting_mask = p_valid ? Slots'(1) << p_slot : '0;
  assign aw_slot      = tail[SlotWidth-1:0] - SlotWidth'(1) - SlotWidth'(p_valid);
  assign aw_position  = aw_slot - head[SlotWidth-1:0];
  assign w_last_held  = axi.wvalid && axi.wlast;
  assign w_unissued   = int'(unstarted) - int'(p_valid);

  always_comb begin
    logic [SlotWidth-1:0] rank;

    for (int slot = 0; slot < Slots; slot++) begin
      rank = SlotWidth'(slot) - head[SlotWidth-1:0];
      entry_mask[slot] = (SlotWidth + 1)'(rank) < entries;
      rank = SlotWidth'(slot) - w_next[SlotWidth-1:0];
      unstarted_mask[slot] = (SlotWidth + 1)'(rank) < unstarted;
    end
  end

  // Table entries from head to tail, all issued but the one waiting for AW
  a_table_entries :
  assert property (@(posedge clk) disable iff (!checking)
      entries <= (SlotWidth + 1)'(Slots) && hazard.write_valid == entry_mask
      && hazard.write_issued == (entry_mask & ~waiting_mask))
  else $error("write table holds %b issued %b from %0d to %0d", hazard.write_valid,
                  hazard.write_issued, head, tail);

  // From the head: the write whose B response was taken, the writes open on
  // the port, the AW register and the write waiting for AW
  a_table_open :
  assert property (@(posedge clk) disable iff (!checking)
      in_flight + int'(b_valid) + int'(axi.awvalid) + int'(p_valid) == int'(entries))
  else $error("%0d table entries for %0d writes in flight", entries, in_flight);

  a_write_waiting :
  assert property (@(posedge clk) disable iff (!checking)
      p_valid -> p_slot == tail[SlotWidth-1:0] - 1'b1)
  else $error("write waiting for AW in slot %0d, not the newest", p_slot);

  a_waiting_range :
  assert property (@(posedge clk) disable iff (!checking)
      p_valid -> hazard.write_page[p_slot] == p_page && hazard.write_first[p_slot] == p_first
      && hazard.write_last[p_slot] == p_last && table_len[p_slot] == p_len)
  else $error("write waiting for AW does not match table slot %0d", p_slot);

  a_aw_entry :
  assert property (@(posedge clk) disable iff (!checking)
      axi.awvalid -> hazard.write_page[aw_slot] == axi.awaddr[AddrWidth-1:PageShift]
      && hazard.write_first[aw_slot] == aw_first && table_len[aw_slot] == LenWidth'(axi.awlen))
  else $error("AW does not match table slot %0d", aw_slot);

  // Every table entry and queued request lies within its page
  for (genvar slot = 0; slot < Slots; slot++) begin : g_table_range
    logic [PageBeatsWidth-1:0] end_beat;

    assign end_beat = PageBeatsWidth'(hazard.write_first[slot]) + PageBeatsWidth'(table_len[slot]);

    a_table_range :
    assert property (@(posedge clk) disable iff (!checking)
        entry_mask[slot] -> hazard.write_last[slot]
        == hazard.write_first[slot] + BeatIndexWidth'(table_len[slot])
        && end_beat < PageBeatsWidth'(PageBeats))
    else $error("write table slot %0d crosses its page", slot);
  end

  // W bursts not yet ended: the last beat held in the W register, the burst
  // being streamed, and the issued writes after them. A new AW is for a
  // write whose burst has not started.
  a_w_state :
  assert property (@(posedge clk) disable iff (!checking)
      started <= entries && unstarted >= (SlotWidth + 1)'(p_valid)
      && (axi.wvalid && !axi.wlast -> w_active)
      && (w_active -> w_beat_index <= w_len && (w_select & (w_select - 1'b1)) == '0 && w_select != '0)
      && (w_active && w_last_held -> w_beat_index == '0)
      && (aw_new -> (SlotWidth + 1)'(aw_position) >= started))
  else
    $error(
        "W stream state: started %0d active %0d beat %0d of %0d",
        started,
        w_active,
        w_beat_index,
        w_len
    );

  a_w_open :
  assert property (@(posedge clk) disable iff (!checking)
      aw_open + int'(aw_new) == int'(w_last_held) + int'(w_active) + w_unissued)
  else $error("%0d bursts open after AW for %0d in the W stream", aw_open, w_unissued);

  // The tracked burst's table slot is the AW register's when it is taken up
  logic [SlotWidth-1:0] w_token_slot;
  logic [SlotWidth-1:0] w_token_offset;
  logic [SlotWidth-1:0] w_token_position;
  logic                 w_token_started;
  logic                 w_token_placed;

  always_ff @(posedge clk) begin
    if (!w_tracking && aw_new) begin
      w_token_slot <= aw_slot;
    end
  end

  assign w_token_offset   = w_token_slot - w_next[SlotWidth-1:0];
  assign w_token_position = w_token_slot - head[SlotWidth-1:0];
  assign w_token_started  = (SlotWidth + 1)'(w_token_position) < started;

  always_comb begin
    if (!w_token_started) begin
      w_token_placed = (w_ahead == int'(w_last_held) + int'(w_active) + int'(w_token_offset))
          && (w_token_seen == 0) && (w_token_beats == int'(table_len[w_token_slot]) + 1);
    end else if (w_active && (w_token_offset == '1)) begin
      w_token_placed = (w_ahead == int'(w_last_held)) && (w_token_beats == int'(w_len) + 1)
          && (w_token_seen == int'(w_beat_index) - int'(axi.wvalid && !axi.wlast));
    end else begin
      w_token_placed = (w_ahead == 0) && w_last_held && (w_token_seen + 1 == w_token_beats)
          && (w_token_offset == (w_active ? SlotWidth'(Slots - 2) : SlotWidth'(Slots - 1)));
    end
  end

  a_w_token_place :
  assert property (@(posedge clk) disable iff (!checking) w_tracking -> w_token_placed)
  else $error("tracked W burst does not match its place in the W stream");

  // Requests of each client: the response register, its table entries and
  // its request buffer, in request order. Its beat buffer holds the rest of
  // the burst being streamed, the beats of its table entries not yet started,
  // and the beats of requests not yet selected.
  for (genvar index = 0; index < NumClients; index++) begin : g_queue
    localparam int RequestCountWidth = $clog2(RequestDepth + 1);
    localparam int PointerWidth = $clog2(RequestDepth);
    localparam int BeatCountWidth = $clog2(MaxBurstBeats + 1);
    localparam int TableBeatsWidth = $clog2(Slots * MaxBurstBeats + 1);

    dma_write_request_t        [     RequestDepth-1:0] requests;
    logic                      [RequestCountWidth-1:0] request_count;
    logic                      [     PointerWidth-1:0] request_pointer;
    logic                      [   BeatCountWidth-1:0] beat_count;
    logic                                              done;
    logic                      [          SlotWidth:0] table_count;
    logic                      [  TableBeatsWidth-1:0] table_beats;
    logic                      [           LenWidth:0] active_beats;
    logic               signed [    TableBeatsWidth:0] unselected_beats;
    logic                                              token_placed;
    logic                                              requests_in_page;

    for (genvar entry = 0; entry < RequestDepth; entry++) begin : g_entry
      assign requests[entry] = dgv_wdma.g_client[index].u_requests.storage[entry];
    end

    assign request_count   = dgv_wdma.g_client[index].u_requests.count;
    assign request_pointer = dgv_wdma.g_client[index].u_requests.read_pointer;
    assign beat_count      = dgv_wdma.g_client[index].u_beats.count;
    assign done            = client[index].done_valid;
    assign active_beats    = (w_active && w_select[index])
        ? (LenWidth + 1)'(w_len) - (LenWidth + 1)'(w_beat_index) + 1'b1 : '0;

    // Beats buffered for requests not yet selected
    always_ff @(posedge clk) begin
      if (!rst_n || dropped) begin
        unselected_beats <= '0;
      end else begin
        unselected_beats <= unselected_beats
            + (TableBeatsWidth + 1)'(client[index].data_valid && client[index].data_ready)
            - ((select && grant[index]) ? (TableBeatsWidth + 1)'(request_head[index].len) + 1'b1
            : '0);
      end
    end

    // The tracked request's place in the request buffer until its
    // selection, and its table slot from then to its response
    logic [            Slots-1:0] member;
    logic [            Slots-1:0] before_token;
    logic                         request_pop;
    logic                         token_selected;
    logic [RequestCountWidth-1:0] token_position;
    logic [        SlotWidth-1:0] token_slot;
    logic [        SlotWidth-1:0] token_rank;
    logic [          SlotWidth:0] token_ahead;

    assign request_pop = select && grant[index];

    always_ff @(posedge clk) begin
      if (!rst_n || dropped) begin
        token_selected <= 1'b0;
      end else if (!g_client[index].tracking) begin
        token_selected <= 1'b0;
        token_position <= request_count - RequestCountWidth'(request_pop);
      end else if (!token_selected && request_pop) begin
        if (token_position == '0) begin
          token_selected <= 1'b1;
          token_slot     <= tail[SlotWidth-1:0];
        end else begin
          token_position <= token_position - 1'b1;
        end
      end
    end

    assign token_rank = token_slot - head[SlotWidth-1:0];

    always_comb begin
      logic [SlotWidth-1:0] rank;
      logic [PointerWidth-1:0] position;

      table_count = '0;
      table_beats = '0;
      token_ahead = '0;
      for (int slot = 0; slot < Slots; slot++) begin
        rank = SlotWidth'(slot) - head[SlotWidth-1:0];
        member[slot] = entry_mask[slot] && (table_client[slot] == ClientWidth'(index));
        before_token[slot] = entry_mask[slot] && (rank < token_rank);
        table_count = table_count + (SlotWidth + 1)'(member[slot]);
        token_ahead = token_ahead + (SlotWidth + 1)'(member[slot] && before_token[slot]);
        if (unstarted_mask[slot] && (table_client[slot] == ClientWidth'(index))) begin
          table_beats = table_beats + TableBeatsWidth'(table_len[slot]) + 1'b1;
        end
      end

      if (!token_selected) begin
        position = request_pointer + PointerWidth'(token_position);
        token_placed = (token_position < request_count)
            && (g_client[index].ahead == int'(done) + int'(table_count) + int'(token_position))
            && (TagWidth'(requests[position].tag) == g_client[index].token_tag);
      end else if (entry_mask[token_slot]) begin
        token_placed = (table_client[token_slot] == ClientWidth'(index))
            && (table_tag[token_slot] == g_client[index].token_tag)
            && (g_client[index].ahead == int'(done) + int'(token_ahead));
      end else begin
        token_placed = done && (g_client[index].ahead == 0)
            && (client[index].done_tag == g_client[index].token_tag);
      end

      requests_in_page = 1'b1;
      for (int entry = 0; entry < RequestDepth; entry++) begin
        position = request_pointer + PointerWidth'(entry);
        if (RequestCountWidth'(entry) < request_count) begin
          if (requests[position].last
              != requests[position].first + BeatIndexWidth'(requests[position].len)
              || PageBeatsWidth'(requests[position].first) + PageBeatsWidth'(requests[position].len)
              >= PageBeatsWidth'(PageBeats)) begin
            requests_in_page = 1'b0;
          end
        end
      end
    end

    a_client_open :
    assert property (@(posedge clk) disable iff (!checking)
        g_client[index].open == int'(done) + int'(table_count) + int'(request_count))
    else $error("client %0d has %0d requests open and %0d in the DMA", index, g_client[index].open,
                    int'(done) + int'(table_count) + int'(request_count));

    a_client_token :
    assert property (@(posedge clk) disable iff (!checking) g_client[index].tracking -> token_placed)
    else $error("client %0d tracked request is not at its place in the DMA", index);

    a_request_range :
    assert property (@(posedge clk) disable iff (!checking) requests_in_page)
    else $error("client %0d buffered request crosses its page", index);

    a_beat_count :
    assert property (@(posedge clk) disable iff (!checking)
        !unselected_beats[TableBeatsWidth] && (TableBeatsWidth + 1)'(beat_count)
        == (TableBeatsWidth + 1)'(active_beats) + (TableBeatsWidth + 1)'(table_beats)
        + unselected_beats)
    else $error("client %0d beat buffer holds %0d beats for %0d", index, beat_count,
                    int'(active_beats) + int'(table_beats) + int'(unselected_beats));

    // A checker that has not settled sees its counts as reset left them
`ifdef FORMAL
    always_comb begin
      if (rst_n && !settled) begin
        i_client_reset :
        assert (g_client[index].open == 0 && !g_client[index].tracking && unselected_beats == '0);
      end
    end
`else
    a_client_reset :
    assert property (@(posedge clk) disable iff (!rst_n)
        !settled -> g_client[index].open == 0 && !g_client[index].tracking
        && unselected_beats == '0)
    else $error("client %0d counts not cleared by reset", index);
`endif
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n && !settled) begin
      i_checker_reset : assert (in_flight == 0 && aw_open == 0 && !aw_waiting && !w_tracking);
    end
  end
`else
  a_checker_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      !settled -> in_flight == 0 && aw_open == 0 && !aw_waiting && !w_tracking)
  else $error("write counts not cleared by reset");
`endif

endmodule

bind dgv_wdma dgv_wdma_checker #(
    .NumClients  (NumClients),
    .Slots       (Slots),
    .RequestDepth(RequestDepth),
    .TagWidth    (TagWidth)
) u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .client      (client),
    .axi         (axi),
    .ctrl        (ctrl),
    .hazard      (hazard),
    .select      (select),
    .p_move      (p_move),
    .read_overlap(read_overlap),
    .grant       (grant),
    .request_head(request_head),
    .head        (head_q),
    .tail        (tail_q),
    .p_valid     (p_valid_q),
    .p_slot      (p_slot_q),
    .p_page      (p_request_q.page),
    .p_first     (p_request_q.first),
    .p_last      (p_request_q.last),
    .p_len       (p_request_q.len),
    .b_valid     (b_valid_q),
    .w_next      (w_next_q),
    .w_active    (w_active_q),
    .w_select    (w_select_q),
    .w_len       (w_len_q),
    .w_beat_index(w_beat_q),
    .table_client(table_client),
    .table_len   (table_len),
    .table_tag   (table_tag)
);
