// =============================================================================
// dgv_wdma_checker.sv
// Assertions of the write DMA
// =============================================================================

module dgv_wdma_checker
  import dgv_pkg::*;
#(
    parameter int NumClients = 2,
    parameter int Slots = 16
) (
    input logic                   clk,
    input logic                   rst_n,
          dgv_wr_if.dma           client      [NumClients],
          dgv_axi_if.write_master axi,
          dgv_dma_ctrl_if.dma     ctrl,
          dgv_hazard_if.writer    hazard,
    input logic                   select,
    input logic                   p_move,
    input logic                   read_overlap
);

  localparam int TagWidth = client[0].TagWidth;
  localparam int PageShift = hazard.PageShift;
  localparam int BeatShift = hazard.BeatShift;
  localparam int BeatIndexWidth = hazard.BeatIndexWidth;
  localparam int PageBeats = 1 << BeatIndexWidth;

  default clocking @(posedge clk);
  endclocking

  // Attempts start once every sampled value is from out of reset, because the
  // reset input may change at the same clock edge as the sampling
  logic settled;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  default disable iff (!rst_n || !settled);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_reset_valid :
  assert property (@(posedge clk) disable iff (1'b0)
      !rst_n |-> !axi.awvalid && !axi.wvalid && !axi.bready)
  else $error("AXI valid or ready high in reset");

  a_bready_high :
  assert property (axi.bready)
  else $error("bready low out of reset");

  // ---------------------------------------------------------------------------
  // Client requests, beats and responses
  // ---------------------------------------------------------------------------
  // Flush comes only with stop
  a_flush_with_stop :
  assert property (ctrl.flush |-> ctrl.stop)
  else $error("flush raised without stop");

  for (genvar index = 0; index < NumClients; index++) begin : g_client
    logic [BeatIndexWidth:0] end_beat;
    int                      request_beats[$];
    logic [    TagWidth-1:0] request_tags [$];
    int                      burst_beats  [$];
    int                      beats_seen;

    assign end_beat = {1'b0, client[index].req_addr[PageShift-1:BeatShift]}
        + (BeatIndexWidth + 1)'(client[index].req_beats);

    a_request_aligned :
    assert property (client[index].req_valid |-> client[index].req_addr[BeatShift-1:0] == '0)
    else $error("client %0d request address %h not 16-byte aligned", index, client[index].req_addr);

    a_request_beats :
    assert property (client[index].req_valid
        |-> client[index].req_beats inside {[1 : MaxBurstBeats]})
    else $error("client %0d request of %0d beats", index, client[index].req_beats);

    a_request_page :
    assert property (client[index].req_valid |-> end_beat <= (BeatIndexWidth + 1)'(PageBeats))
    else $error("client %0d request at %h crosses 4 KB", index, client[index].req_addr);

    // A flushed client withdraws a request that stop held off
    a_request_stable :
    assert property (disable iff (!rst_n || !settled || ctrl.stop)
        client[index].req_valid && !client[index].req_ready
        |=> client[index].req_valid && $stable(
        client[index].req_addr
    ) && $stable(
        client[index].req_beats
    ) && $stable(
        client[index].req_tag
    ))
    else $error("client %0d request changed before it was taken", index);

    a_stop_holds_clients :
    assert property (ctrl.stop |-> !client[index].req_ready)
    else $error("client %0d request taken during stop", index);

    // Beats per request and responses in request order. Beats may run ahead
    // of their request, so burst lengths and requests are paired in order.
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
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AW channel
  // ---------------------------------------------------------------------------
  logic [BeatIndexWidth:0] aw_end_beat;
  logic                    aw_new;

  assign aw_end_beat = {1'b0, axi.awaddr[PageShift-1:BeatShift]}
      + (BeatIndexWidth + 1)'(axi.awlen) + 1'b1;
  assign aw_new = axi.awvalid && !$past(axi.awvalid && !axi.awready);

  a_aw_stable :
  assert property (axi.awvalid && !axi.awready |=> axi.awvalid && $stable(
      axi.awaddr
  ) && $stable(
      axi.awlen
  ))
  else $error("AW payload changed or valid dropped before awready");

  a_aw_fields :
  assert property (axi.awvalid
      |-> axi.awaddr[BeatShift-1:0] == '0 && int'(axi.awlen) < MaxBurstBeats
      && axi.awid == '0 && axi.awsize == 3'(BeatShift) && axi.awburst == 2'b01
      && axi.awcache == 4'b0011 && axi.awprot == 3'b000 && !axi.awlock)
  else $error("illegal AW fields: addr %h len %0d", axi.awaddr, axi.awlen);

  a_aw_page :
  assert property (axi.awvalid |-> aw_end_beat <= (BeatIndexWidth + 1)'(PageBeats))
  else $error("AW at %h len %0d crosses 4 KB", axi.awaddr, axi.awlen);

  a_stop_blocks_select :
  assert property (select |-> !ctrl.stop)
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
  assert property (p_move |-> !read_overlap)
  else $error("write moved to AW over a pending read of its range");

  a_aw_read_exclusive :
  assert property (axi.awvalid |-> !aw_read_overlap)
  else $error("AW at %h up while an overlapping read waits on AR", axi.awaddr);

  a_table_issued :
  assert property ((hazard.write_issued & ~hazard.write_valid) == '0)
  else $error("write table entry issued but not valid");

  // ---------------------------------------------------------------------------
  // W channel
  // ---------------------------------------------------------------------------
  int aw_beats  [$];
  int w_beats;
  int in_flight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_beats.delete();
      w_beats   <= 0;
      in_flight <= 0;
    end else begin
      if (aw_new) begin
        aw_beats.push_back(int'(axi.awlen) + 1);
      end
      if (axi.wvalid && axi.wready) begin
        a_w_after_aw :
        assert (aw_beats.size() > 0)
        else $error("W beat with no AW raised before it");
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
      in_flight <= in_flight + int'(axi.awvalid && axi.awready) - int'(axi.bvalid && axi.bready);
    end
  end

  a_w_stable :
  assert property (axi.wvalid && !axi.wready |=> axi.wvalid && $stable(
      axi.wdata
  ) && $stable(
      axi.wstrb
  ) && $stable(
      axi.wlast
  ))
  else $error("W payload changed or valid dropped before wready");

  a_w_no_gap :
  assert property (axi.wvalid && axi.wready && !axi.wlast |=> axi.wvalid)
  else $error("W burst stalled for data");

  a_in_flight :
  assert property (in_flight <= Slots)
  else $error("%0d writes in flight", in_flight);

  a_b_expected :
  assert property (axi.bvalid |-> in_flight > 0)
  else $error("B response with no write in flight");

  // ---------------------------------------------------------------------------
  // Responses, error and idle
  // ---------------------------------------------------------------------------
  logic [NumClients-1:0] done_valid;

  for (genvar index = 0; index < NumClients; index++) begin : g_done
    assign done_valid[index] = client[index].done_valid;
  end

  a_done_onehot :
  assert property ($onehot0(done_valid))
  else $error("one B response routed to several clients");

  a_done_delivered :
  assert property (axi.bvalid && axi.bready |-> ##2 done_valid != '0)
  else $error("B response not routed to a client");

  a_done_source :
  assert property (done_valid != '0 |-> $past(axi.bvalid && axi.bready, 2))
  else $error("response to a client without a B response");

  a_error_raised :
  assert property (axi.bvalid && axi.bready && axi.bresp[1] |-> ##2 ctrl.error)
  else $error("error response on B not reported");

  a_error_source :
  assert property (ctrl.error |-> $past(axi.bvalid && axi.bready && axi.bresp[1], 2))
  else $error("error reported without an error response");

  a_idle :
  assert property (ctrl.idle |-> in_flight == 0 && !axi.awvalid && !axi.wvalid
      && hazard.write_valid == '0)
  else $error("idle while a write is outstanding");

endmodule

bind dgv_wdma dgv_wdma_checker #(
    .NumClients(NumClients),
    .Slots(Slots)
) u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .client      (client),
    .axi         (axi),
    .ctrl        (ctrl),
    .hazard      (hazard),
    .select      (select),
    .p_move      (p_move),
    .read_overlap(read_overlap)
);
