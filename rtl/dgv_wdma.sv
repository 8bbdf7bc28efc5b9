// =============================================================================
// dgv_wdma.sv
// Write DMA: data buffers, AW issue, W streaming, B routing
// =============================================================================

module dgv_wdma
  import dgv_pkg::*;
#(
    parameter int NumClients = 2
) (
    input logic                   clk,
    input logic                   rst_n,
          dgv_wr_if.dma           client[NumClients],
          dgv_axi_if.write_master axi,
          dgv_dma_ctrl_if.dma     ctrl,
          dgv_hazard_if.writer    hazard
);

  // ---------------------------------------------------------------------------
  // Sizes and AXI constants
  // ---------------------------------------------------------------------------
  localparam int TagWidth = client[0].TagWidth;
  localparam int ClientWidth = (NumClients > 1) ? $clog2(NumClients) : 1;
  localparam int LenWidth = $clog2(MaxBurstBeats);
  localparam int Slots = hazard.WriteSlots;
  localparam int SlotWidth = $clog2(Slots);
  localparam int PageShift = hazard.PageShift;
  localparam int BeatShift = hazard.BeatShift;
  localparam int PageWidth = hazard.PageWidth;
  localparam int BeatIndexWidth = hazard.BeatIndexWidth;
  localparam int BufferBeats = MaxBurstBeats;
  localparam int RequestDepth = 4;
  localparam int BeatWidth = AxiDataWidth + AxiStrbWidth;
  localparam int CompleteWidth = $clog2(BufferBeats + 1);

  localparam logic [2:0] AxiSizeBeat = 3'(BeatShift);
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [3:0] AxiCacheModifiable = 4'b0011;

  if (TagWidth > DmaTagWidth || PageWidth != DmaPageWidth
      || BeatIndexWidth != DmaBeatIndexWidth) begin : g_request_check
    $error("dgv_wdma request fields do not fit dma_write_request_t");
  end

  typedef struct packed {
    logic [PageWidth-1:0]      page;
    logic [BeatIndexWidth-1:0] first;
    logic [BeatIndexWidth-1:0] last;
    logic [LenWidth-1:0]       len;
  } range_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
  } beat_t;

  // ---------------------------------------------------------------------------
  // Client buffers
  // ---------------------------------------------------------------------------
  // A request is eligible once its last beat is buffered. Beats come in
  // request order, so that holds when more last beats were pushed than
  // requests were issued.
  logic               [NumClients-1:0] eligible;
  dma_write_request_t [NumClients-1:0] request_head;
  beat_t              [NumClients-1:0] beat_head;
  logic               [NumClients-1:0] beat_empty;
  logic                                buffer_rst_n;
  logic               [NumClients-1:0] beat_pop;
  logic               [NumClients-1:0] grant;
  logic                                select;

  for (genvar index = 0; index < NumClients; index++) begin : g_client
    dma_write_request_t                     request_in;
    logic                                   request_full;
    logic                                   request_empty;
    logic                                   request_push;
    logic                                   request_pop;
    logic               [       LenWidth:0] beats;
    logic               [     LenWidth-1:0] len;
    logic                                   beat_full;
    logic                                   beat_push;
    logic                                   last_push;
    logic               [CompleteWidth-1:0] complete_q;

    logic                                   unused_offset;

    // Requests are 16-byte aligned
    assign unused_offset = ^client[index].req_addr[BeatShift-1:0];
    assign beats = client[index].req_beats;
    assign len = LenWidth'(beats - 1'b1);
    assign request_in = '{
            page: client[index].req_addr[AddrWidth-1:PageShift],
            first: client[index].req_addr[PageShift-1:BeatShift],
            last: client[index].req_addr[PageShift-1:BeatShift] + BeatIndexWidth'(len),
            len: len,
            tag: DmaTagWidth'(client[index].req_tag)
        };

    // Stop holds off new requests; beats of accepted ones are still taken
    assign client[index].req_ready = !request_full && !ctrl.stop;
    assign request_push = client[index].req_valid && !request_full && !ctrl.stop;
    assign request_pop = select && grant[index];

    dgv_fifo #(
        .Width($bits(dma_write_request_t)),
        .Depth(RequestDepth)
    ) u_requests (
        .clk      (clk),
        .rst_n    (buffer_rst_n),
        .push     (request_push),
        .push_data(request_in),
        .pop      (request_pop),
        .pop_data (request_head[index]),
        .empty    (request_empty),
        .full     (request_full)
    );

    assign client[index].data_ready = !beat_full;
    assign beat_push = client[index].data_valid && !beat_full;
    assign last_push = beat_push && client[index].data_last;

    dgv_fifo #(
        .Width(BeatWidth),
        .Depth(BufferBeats)
    ) u_beats (
        .clk      (clk),
        .rst_n    (buffer_rst_n),
        .push     (beat_push),
        .push_data({client[index].data, client[index].strb}),
        .pop      (beat_pop[index]),
        .pop_data (beat_head[index]),
        .empty    (beat_empty[index]),
        .full     (beat_full)
    );

    always_ff @(posedge clk) begin
      if (!buffer_rst_n) begin
        complete_q <= '0;
      end else if (last_push && !request_pop) begin
        complete_q <= complete_q + 1'b1;
      end else if (request_pop && !last_push) begin
        complete_q <= complete_q - 1'b1;
      end
    end

    assign eligible[index] = !request_empty && (complete_q != '0);
  end

  // ---------------------------------------------------------------------------
  // Write table
  // ---------------------------------------------------------------------------
  // Writes from selection to B response, in AW order. Pointers carry a wrap
  // bit so that a full table and an empty one differ.
  logic [      Slots-1:0]                     table_valid;
  logic [      Slots-1:0]                     table_issued;
  logic [      Slots-1:0][     PageWidth-1:0] table_page;
  logic [      Slots-1:0][BeatIndexWidth-1:0] table_first;
  logic [      Slots-1:0][BeatIndexWidth-1:0] table_last;
  logic [   LenWidth-1:0]                     table_len    [Slots];
  logic [ClientWidth-1:0]                     table_client [Slots];
  logic [   TagWidth-1:0]                     table_tag    [Slots];
  logic [    SlotWidth:0]                     head_q;
  logic [    SlotWidth:0]                     tail_q;
  logic                                       table_full;
  logic                                       table_empty;
  logic                                       release_head;

  assign table_full   = (head_q == {~tail_q[SlotWidth], tail_q[SlotWidth-1:0]});
  assign table_empty  = (head_q == tail_q);

  // Flush drops the requests that were never selected, with their beats. It
  // waits for an empty table because selected writes still take their W beats
  // from the same buffers. The buffers are synchronous, so their reset doubles
  // as the flush.
  assign buffer_rst_n = rst_n && !(ctrl.flush && table_empty);

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  logic               [ClientWidth-1:0] grant_index;
  dma_write_request_t                   selected;
  logic                                 p_valid_q;
  range_t                               p_request_q;
  logic               [  SlotWidth-1:0] p_slot_q;
  logic                                 p_move;
  logic                                 select_room;

  dgv_arb_rr #(
      .NumRequests(NumClients)
  ) u_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(eligible),
      .advance(select_room),
      .grant  (grant)
  );

  assign select_room = !ctrl.stop && !table_full && (!p_valid_q || p_move);
  assign select      = select_room && (eligible != '0);

  always_comb begin
    selected    = '0;
    grant_index = '0;
    for (int index = 0; index < NumClients; index++) begin
      if (grant[index]) begin
        selected    = selected | request_head[index];
        grant_index = ClientWidth'(index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (select) begin
      table_page[tail_q[SlotWidth-1:0]]   <= selected.page;
      table_first[tail_q[SlotWidth-1:0]]  <= selected.first;
      table_last[tail_q[SlotWidth-1:0]]   <= selected.last;
      table_len[tail_q[SlotWidth-1:0]]    <= selected.len;
      table_client[tail_q[SlotWidth-1:0]] <= grant_index;
      table_tag[tail_q[SlotWidth-1:0]]    <= TagWidth'(selected.tag);
    end
  end

  // ---------------------------------------------------------------------------
  // Issue check
  // ---------------------------------------------------------------------------
  // The selected write waits while the read DMA's AR register holds a read of
  // the same range. That read passed its check before this write entered the
  // table, so it goes first; every later read sees the entry and waits.
  logic read_overlap;
  logic aw_valid_q;

  assign read_overlap = hazard.read_valid
      && (hazard.read_page == p_request_q.page)
      && (p_request_q.first <= hazard.read_last)
      && (hazard.read_first <= p_request_q.last);

  assign p_move = p_valid_q && !read_overlap && (!aw_valid_q || axi.awready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_valid_q <= 1'b0;
    end else if (select) begin
      p_valid_q <= 1'b1;
    end else if (p_move) begin
      p_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (select) begin
      p_request_q <= '{
          page: selected.page,
          first: selected.first,
          last: selected.last,
          len: selected.len
      };
      p_slot_q <= tail_q[SlotWidth-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Table state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q       <= '0;
      tail_q       <= '0;
      table_valid  <= '0;
      table_issued <= '0;
    end else begin
      if (select) begin
        tail_q                              <= tail_q + 1'b1;
        table_valid[tail_q[SlotWidth-1:0]]  <= 1'b1;
        table_issued[tail_q[SlotWidth-1:0]] <= 1'b0;
      end
      if (p_move) begin
        table_issued[p_slot_q] <= 1'b1;
      end
      if (release_head) begin
        head_q                              <= head_q + 1'b1;
        table_valid[head_q[SlotWidth-1:0]]  <= 1'b0;
        table_issued[head_q[SlotWidth-1:0]] <= 1'b0;
      end
    end
  end

  assign hazard.write_valid  = table_valid;
  assign hazard.write_issued = table_issued;
  assign hazard.write_page   = table_page;
  assign hazard.write_first  = table_first;
  assign hazard.write_last   = table_last;

  // ---------------------------------------------------------------------------
  // AW channel
  // ---------------------------------------------------------------------------
  logic [     PageWidth-1:0] aw_page_q;
  logic [BeatIndexWidth-1:0] aw_first_q;
  logic [      LenWidth-1:0] aw_len_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (p_move) begin
      aw_valid_q <= 1'b1;
    end else if (axi.awready) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (p_move) begin
      aw_page_q  <= p_request_q.page;
      aw_first_q <= p_request_q.first;
      aw_len_q   <= p_request_q.len;
    end
  end

  assign axi.awvalid = aw_valid_q && rst_n;
  assign axi.awid    = '0;
  assign axi.awaddr  = {aw_page_q, aw_first_q, BeatShift'(0)};
  assign axi.awlen   = AxiLenWidth'(aw_len_q);
  assign axi.awsize  = AxiSizeBeat;
  assign axi.awburst = AxiBurstIncr;
  assign axi.awlock  = 1'b0;
  assign axi.awcache = AxiCacheModifiable;
  assign axi.awprot  = 3'b000;

  // ---------------------------------------------------------------------------
  // W channel
  // ---------------------------------------------------------------------------
  // Writes are streamed in table order once their AW valid is up. Every beat
  // is buffered before AW, so a burst never waits for data.
  logic  [   SlotWidth:0] w_next_q;
  logic                   w_active_q;
  logic  [NumClients-1:0] w_select_q;
  logic                   w_empty;
  beat_t                  w_head;
  logic  [  LenWidth-1:0] w_len_q;
  logic  [  LenWidth-1:0] w_beat_q;
  logic                   w_valid_q;
  beat_t                  w_beat_data_q;
  logic                   w_last_q;
  logic                   w_room;
  logic                   beat_go;
  logic                   beat_last;
  logic                   w_finish;
  logic                   w_start;
  logic  [ SlotWidth-1:0] w_next_slot;

  assign w_next_slot = w_next_q[SlotWidth-1:0];
  assign w_room = !w_valid_q || axi.wready;
  assign beat_go = w_active_q && w_room && !w_empty;
  assign beat_last = (w_beat_q == w_len_q);
  assign w_finish = beat_go && beat_last;
  assign w_start = (!w_active_q || w_finish) && (w_next_q != tail_q) && table_issued[w_next_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_next_q   <= '0;
      w_active_q <= 1'b0;
      w_select_q <= '0;
      w_len_q    <= '0;
      w_beat_q   <= '0;
    end else if (w_start) begin
      w_next_q   <= w_next_q + 1'b1;
      w_active_q <= 1'b1;
      w_select_q <= NumClients'(1) << table_client[w_next_slot];
      w_len_q    <= table_len[w_next_slot];
      w_beat_q   <= '0;
    end else if (w_finish) begin
      w_active_q <= 1'b0;
    end else if (beat_go) begin
      w_beat_q <= w_beat_q + 1'b1;
    end
  end

  // Buffer of the current write
  assign beat_pop = beat_go ? w_select_q : '0;
  assign w_empty  = ((beat_empty & w_select_q) != '0);

  always_comb begin
    w_head = '0;
    for (int index = 0; index < NumClients; index++) begin
      if (w_select_q[index]) begin
        w_head = w_head | beat_head[index];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
    end else if (beat_go) begin
      w_valid_q <= 1'b1;
    end else if (axi.wready) begin
      w_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_go) begin
      w_beat_data_q <= w_head;
      w_last_q      <= beat_last;
    end
  end

  assign axi.wvalid = w_valid_q && rst_n;
  assign axi.wdata  = w_beat_data_q.data;
  assign axi.wstrb  = w_beat_data_q.strb;
  assign axi.wlast  = w_last_q;

  // ---------------------------------------------------------------------------
  // B channel
  // ---------------------------------------------------------------------------
  // Responses come in AW order (one ID), so each one retires the table head.
  // SLVERR and DECERR both have bit 1 set.
  logic                   b_valid_q;
  logic                   b_error_q;
  logic                   unused_response;
  logic [ NumClients-1:0] done_valid_q;
  logic [   TagWidth-1:0] done_tag_q;
  logic [ClientWidth-1:0] head_client;
  logic [  SlotWidth-1:0] head_slot;

  assign axi.bready   = rst_n;
  assign unused_response = ^{axi.bid, axi.bresp[0]};
  assign head_slot    = head_q[SlotWidth-1:0];
  assign head_client  = table_client[head_slot];
  assign release_head = b_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= axi.bvalid;
    end
  end

  always_ff @(posedge clk) begin
    if (axi.bvalid) begin
      b_error_q <= axi.bresp[1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid_q <= '0;
    end else begin
      for (int index = 0; index < NumClients; index++) begin
        done_valid_q[index] <= b_valid_q && (head_client == ClientWidth'(index));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid_q) begin
      done_tag_q <= table_tag[head_slot];
    end
  end

  for (genvar index = 0; index < NumClients; index++) begin : g_client_done
    assign client[index].done_valid = done_valid_q[index];
    assign client[index].done_tag   = done_tag_q;
  end

  // ---------------------------------------------------------------------------
  // Error and idle
  // ---------------------------------------------------------------------------
  logic error_q;
  logic idle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_q <= 1'b0;
      idle_q  <= 1'b1;
    end else begin
      error_q <= b_valid_q && b_error_q;
      idle_q  <= table_empty && !select && (done_valid_q == '0);
    end
  end

  assign ctrl.error = error_q;
  assign ctrl.idle  = idle_q;

endmodule
