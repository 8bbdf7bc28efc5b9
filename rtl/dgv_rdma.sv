// =============================================================================
// dgv_rdma.sv
// Read DMA: client queues, AR issue, R routing
// =============================================================================

module dgv_rdma
  import dgv_pkg::*;
#(
    parameter int NumClients = 2
) (
    input logic                  clk,
    input logic                  rst_n,
          dgv_rd_if.dma          client[NumClients],
          dgv_axi_if.read_master axi,
          dgv_dma_ctrl_if.dma    ctrl,
          dgv_hazard_if.reader   hazard
);

  // ---------------------------------------------------------------------------
  // Sizes and AXI constants
  // ---------------------------------------------------------------------------
  localparam int TagWidth = client[0].TagWidth;
  localparam int ClientWidth = (NumClients > 1) ? $clog2(NumClients) : 1;
  localparam int Slots = MaxReadsInFlight;
  localparam int SlotWidth = $clog2(Slots);
  localparam int LenWidth = $clog2(MaxBurstBeats);
  localparam int WriteSlots = hazard.WriteSlots;
  localparam int PageShift = hazard.PageShift;
  localparam int BeatShift = hazard.BeatShift;
  localparam int PageWidth = hazard.PageWidth;
  localparam int BeatIndexWidth = hazard.BeatIndexWidth;

  localparam logic [2:0] AxiSizeBeat = 3'(BeatShift);
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [3:0] AxiCacheModifiable = 4'b0011;

  if (TagWidth > DmaTagWidth || ClientWidth > DmaClientWidth || PageWidth != DmaPageWidth
      || BeatIndexWidth != DmaBeatIndexWidth) begin : g_request_check
    $error("dgv_rdma request fields do not fit dma_read_request_t");
  end

  // ---------------------------------------------------------------------------
  // Client queues
  // ---------------------------------------------------------------------------
  // Every client has its own queue of requests that wait for AR, so a read
  // held by the hazard check stops only the later reads of its own client.
  // A queue is a head register and one spare register behind it. The hazard
  // check, the arbiter and the slot loads see only the head register.
  logic              [NumClients-1:0] request_valid;
  logic              [NumClients-1:0] queue_push;
  logic              [NumClients-1:0] queue_pop;
  logic              [NumClients-1:0] head_valid;
  logic              [NumClients-1:0] spare_valid;
  dma_read_request_t [NumClients-1:0] queue_request;
  dma_read_request_t [NumClients-1:0] queue_head;
  dma_read_request_t [NumClients-1:0] queue_spare;
  logic              [NumClients-1:0] head_hold;
  logic              [NumClients-1:0] eligible;
  logic              [NumClients-1:0] grant;
  logic                               ar_load;
  logic                               ar_room;
  logic                               pending_rst_n;

  // The queues are synchronous, so their reset doubles as the flush of
  // requests that were accepted but never issued
  assign pending_rst_n = rst_n && !ctrl.flush;

  for (genvar index = 0; index < NumClients; index++) begin : g_client_request
    logic              [    LenWidth:0] beats;
    logic                               unused_offset;
    logic                               head_load;
    logic                               head_valid_q;
    logic                               spare_valid_q;
    dma_read_request_t                  head_q;
    dma_read_request_t                  spare_q;
    logic              [WriteSlots-1:0] write_overlap;

    // Requests are 16-byte aligned
    assign unused_offset = ^client[index].req_addr[BeatShift-1:0];
    assign beats = client[index].req_beats;
    assign queue_request[index] = '{
            page: client[index].req_addr[AddrWidth-1:PageShift],
            first: client[index].req_addr[PageShift-1:BeatShift],
            last: client[index].req_addr[PageShift-1:BeatShift] + BeatIndexWidth'(beats - 1'b1),
            len: LenWidth'(beats - 1'b1),
            client: DmaClientWidth'(index),
            tag: DmaTagWidth'(client[index].req_tag)
        };

    // Stop holds every client off
    assign client[index].req_ready = !ctrl.stop && !spare_valid[index];
    assign request_valid[index] = client[index].req_valid;
    assign queue_push[index] = request_valid[index] && client[index].req_ready;

    // Head and spare registers. The head is refilled in the cycle it issues,
    // from the spare or else straight from the client, so one client can
    // issue in every cycle.
    assign head_load = !head_valid_q || queue_pop[index];

    always_ff @(posedge clk) begin
      if (!pending_rst_n) begin
        head_valid_q  <= 1'b0;
        spare_valid_q <= 1'b0;
      end else begin
        if (head_load) begin
          head_valid_q <= spare_valid_q || queue_push[index];
        end
        spare_valid_q <= !head_load && (spare_valid_q || queue_push[index]);
      end
    end

    always_ff @(posedge clk) begin
      if (head_load) begin
        head_q <= spare_valid[index] ? queue_spare[index] : queue_request[index];
      end
    end

    // A push never meets a full spare, so the spare takes every request and
    // keeps it only while the head does not move
    always_ff @(posedge clk) begin
      if (queue_push[index]) begin
        spare_q <= queue_request[index];
      end
    end

    assign head_valid[index]  = head_valid_q;
    assign spare_valid[index] = spare_valid_q;
    assign queue_head[index]  = head_q;
    assign queue_spare[index] = spare_q;

    // A head that overlaps a write the write DMA holds, issued or not, waits
    // for its B response. The check runs on the head register in the cycle of
    // the AR load, so a write that enters the table in the cycle the head is
    // loaded already holds it.
    for (genvar slot = 0; slot < WriteSlots; slot++) begin : g_hazard
      assign write_overlap[slot] = hazard.write_valid[slot]
          && (hazard.write_page[slot] == head_q.page)
          && (head_q.first <= hazard.write_last[slot])
          && (hazard.write_first[slot] <= head_q.last);
    end

    assign head_hold[index] = head_valid[index] && (write_overlap != '0);
    assign eligible[index]  = head_valid[index] && !head_hold[index];
  end

  logic unused_issued;

  assign unused_issued = ^hazard.write_issued;

  // ---------------------------------------------------------------------------
  // AR arbitration
  // ---------------------------------------------------------------------------
  dma_read_request_t head;

  dgv_arb_rr #(
      .NumRequests(NumClients)
  ) u_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(eligible),
      .advance(ar_load),
      .grant  (grant)
  );

  assign queue_pop = ar_load ? grant : '0;

  always_comb begin
    head = '0;
    for (int index = 0; index < NumClients; index++) begin
      if (grant[index]) begin
        head = head | queue_head[index];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot allocation and AR issue
  // ---------------------------------------------------------------------------
  logic [         Slots-1:0] slot_busy;
  logic [         Slots-1:0] slot_free;
  logic [         Slots-1:0] free_onehot;
  logic [     SlotWidth-1:0] free_index;
  logic [         Slots-1:0] slot_release;
  logic [   ClientWidth-1:0] slot_client  [Slots];
  logic [      TagWidth-1:0] slot_tag     [Slots];
  logic                      ar_valid_q;
  logic [     PageWidth-1:0] ar_page_q;
  logic [BeatIndexWidth-1:0] ar_first_q;
  logic [BeatIndexWidth-1:0] ar_last_q;
  logic [      LenWidth-1:0] ar_len_q;
  logic [     SlotWidth-1:0] ar_id_q;

  assign slot_free   = ~slot_busy;
  assign free_onehot = slot_free & (~slot_free + 1'b1);

  always_comb begin
    free_index = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (free_onehot[slot]) begin
        free_index = SlotWidth'(slot);
      end
    end
  end

  assign ar_room = !ctrl.stop && (slot_free != '0) && (!ar_valid_q || axi.arready);
  assign ar_load = (eligible != '0) && ar_room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
    end else if (axi.arready) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      ar_page_q  <= head.page;
      ar_first_q <= head.first;
      ar_last_q  <= head.last;
      ar_len_q   <= head.len;
      ar_id_q    <= free_index;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy <= '0;
    end else begin
      slot_busy <= (slot_busy | (ar_load ? free_onehot : '0)) & ~slot_release;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      slot_client[free_index] <= ClientWidth'(head.client);
      slot_tag[free_index]    <= TagWidth'(head.tag);
    end
  end

  // AR channel
  assign axi.arvalid       = ar_valid_q && rst_n;
  assign axi.arid          = ar_id_q;
  assign axi.araddr        = {ar_page_q, ar_first_q, BeatShift'(0)};
  assign axi.arlen         = AxiLenWidth'(ar_len_q);
  assign axi.arsize        = AxiSizeBeat;
  assign axi.arburst       = AxiBurstIncr;
  assign axi.arlock        = 1'b0;
  assign axi.arcache       = AxiCacheModifiable;
  assign axi.arprot        = 3'b000;

  // Pending read for the write DMA's issue check
  assign hazard.read_valid = ar_valid_q;
  assign hazard.read_page  = ar_page_q;
  assign hazard.read_first = ar_first_q;
  assign hazard.read_last  = ar_last_q;

  // ---------------------------------------------------------------------------
  // R input register
  // ---------------------------------------------------------------------------
  // Clients reserve room for whole bursts, so R is never back-pressured.
  logic                    r_valid_q;
  logic [   SlotWidth-1:0] r_id_q;
  logic [AxiDataWidth-1:0] r_data_q;
  logic                    r_error_q;
  logic                    unused_rresp;
  logic                    r_last_q;

  assign axi.rready   = rst_n;
  assign unused_rresp = axi.rresp[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= axi.rvalid;
    end
  end

  always_ff @(posedge clk) begin
    if (axi.rvalid) begin
      r_id_q <= axi.rid;
      r_data_q <= axi.rdata;
      r_error_q <= axi.rresp[1];
      r_last_q <= axi.rlast;
    end
  end

  // The last beat frees its slot
  always_comb begin
    slot_release = '0;
    if (r_valid_q && r_last_q) begin
      slot_release[r_id_q] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Client data
  // ---------------------------------------------------------------------------
  logic [  NumClients-1:0] out_valid_q;
  logic [AxiDataWidth-1:0] out_data_q;
  logic                    out_last_q;
  logic [    TagWidth-1:0] out_tag_q;
  logic [ ClientWidth-1:0] r_client;

  assign r_client = slot_client[r_id_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= '0;
    end else begin
      for (int index = 0; index < NumClients; index++) begin
        out_valid_q[index] <= r_valid_q && (r_client == ClientWidth'(index));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid_q) begin
      out_data_q <= r_data_q;
      out_last_q <= r_last_q;
      out_tag_q  <= slot_tag[r_id_q];
    end
  end

  for (genvar index = 0; index < NumClients; index++) begin : g_client_data
    assign client[index].data_valid = out_valid_q[index];
    assign client[index].data       = out_data_q;
    assign client[index].data_last  = out_last_q;
    assign client[index].data_tag   = out_tag_q;
  end

  // ---------------------------------------------------------------------------
  // Error and idle
  // ---------------------------------------------------------------------------
  // SLVERR and DECERR both have bit 1 set; the beat is still delivered.
  logic error_q;
  logic idle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_q <= 1'b0;
      idle_q  <= 1'b1;
    end else begin
      error_q <= r_valid_q && r_error_q;
      idle_q  <= (slot_busy == '0) && !ar_load && !r_valid_q && (out_valid_q == '0);
    end
  end

  assign ctrl.error = error_q;
  assign ctrl.idle  = idle_q;

endmodule
