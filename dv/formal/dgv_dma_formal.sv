// =============================================================================
// dgv_dma_formal.sv
// Proof harness of the read and write DMAs together
// =============================================================================

module dgv_dma_formal
  import dgv_pkg::*;
#(
    parameter int NumReadClients  = 2,
    parameter int NumWriteClients = 2,
    parameter int TagWidth        = 3,
    parameter int PageBits        = 1,
    parameter int DataBits        = 8
) (
    input logic clk,
    input logic rst_n,

    // Read clients
    input logic  [NumReadClients-1:0]               rd_req_valid,
    input addr_t [NumReadClients-1:0]               rd_req_addr,
    input logic  [NumReadClients-1:0][         4:0] rd_req_beats,
    input logic  [NumReadClients-1:0][TagWidth-1:0] rd_req_tag,
    input logic                                     rd_stop,
    input logic                                     rd_flush,

    // Write clients
    input logic  [NumWriteClients-1:0]                   wr_req_valid,
    input addr_t [NumWriteClients-1:0]                   wr_req_addr,
    input logic  [NumWriteClients-1:0][             4:0] wr_req_beats,
    input logic  [NumWriteClients-1:0][    TagWidth-1:0] wr_req_tag,
    input logic  [NumWriteClients-1:0]                   wr_data_valid,
    input logic  [NumWriteClients-1:0][AxiDataWidth-1:0] wr_data,
    input logic  [NumWriteClients-1:0][AxiStrbWidth-1:0] wr_strb,
    input logic  [NumWriteClients-1:0]                   wr_data_last,
    input logic                                          wr_stop,
    input logic                                          wr_flush,

    // Length of every request of a write client, constant over the run
    input logic [NumWriteClients-1:0][4:0] burst_beats,

    // AXI4 slave
    input logic                    m_axi_awready,
    input logic                    m_axi_wready,
    input logic [  AxiIdWidth-1:0] m_axi_bid,
    input logic [             1:0] m_axi_bresp,
    input logic                    m_axi_bvalid,
    input logic                    m_axi_arready,
    input logic [  AxiIdWidth-1:0] m_axi_rid,
    input logic [AxiDataWidth-1:0] m_axi_rdata,
    input logic [             1:0] m_axi_rresp,
    input logic                    m_axi_rlast,
    input logic                    m_axi_rvalid
);

  // ---------------------------------------------------------------------------
  // Address and data narrowing
  // ---------------------------------------------------------------------------
  // Requests stay within the lowest pages, so that reads and writes meet. Data
  // bits above DataBits are tied to zero, because the DMAs move every data bit
  // alike and no property looks at their values beyond a copy.
  localparam int PageShift = 12;
  localparam int LowAddrBits = PageShift + PageBits;

  addr_t [ NumReadClients-1:0]                   rd_addr;
  addr_t [NumWriteClients-1:0]                   wr_addr;
  logic  [NumWriteClients-1:0][AxiDataWidth-1:0] wr_data_low;
  logic  [NumWriteClients-1:0][AxiStrbWidth-1:0] wr_strb_low;
  logic  [   AxiDataWidth-1:0]                   rdata_low;

  for (genvar index = 0; index < NumReadClients; index++) begin : g_read_narrow
    assign rd_addr[index] = AddrWidth'(rd_req_addr[index][LowAddrBits-1:0]);
  end

  for (genvar index = 0; index < NumWriteClients; index++) begin : g_write_narrow
    assign wr_addr[index]     = AddrWidth'(wr_req_addr[index][LowAddrBits-1:0]);
    assign wr_data_low[index] = AxiDataWidth'(wr_data[index][DataBits-1:0]);
    assign wr_strb_low[index] = AxiStrbWidth'(wr_strb[index][DataBits/8-1:0]);
  end

  assign rdata_low = AxiDataWidth'(m_axi_rdata[DataBits-1:0]);

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic  [ NumReadClients-1:0] rd_req_ready;
  logic  [ NumReadClients-1:0] rd_data_valid;
  logic  [   AxiDataWidth-1:0] rd_data;
  logic                        rd_data_last;
  logic  [       TagWidth-1:0] rd_data_tag;
  logic                        rd_error;
  logic                        rd_idle;
  logic  [NumWriteClients-1:0] wr_req_ready;
  logic  [NumWriteClients-1:0] wr_data_ready;
  logic  [NumWriteClients-1:0] wr_done_valid;
  logic  [       TagWidth-1:0] wr_done_tag;
  logic                        wr_error;
  logic                        wr_idle;
  logic  [     AxiIdWidth-1:0] m_axi_awid;
  addr_t                       m_axi_awaddr;
  logic  [    AxiLenWidth-1:0] m_axi_awlen;
  logic  [                2:0] m_axi_awsize;
  logic  [                1:0] m_axi_awburst;
  logic                        m_axi_awlock;
  logic  [                3:0] m_axi_awcache;
  logic  [                2:0] m_axi_awprot;
  logic                        m_axi_awvalid;
  logic  [   AxiDataWidth-1:0] m_axi_wdata;
  logic  [   AxiStrbWidth-1:0] m_axi_wstrb;
  logic                        m_axi_wlast;
  logic                        m_axi_wvalid;
  logic                        m_axi_bready;
  logic  [     AxiIdWidth-1:0] m_axi_arid;
  addr_t                       m_axi_araddr;
  logic  [    AxiLenWidth-1:0] m_axi_arlen;
  logic  [                2:0] m_axi_arsize;
  logic  [                1:0] m_axi_arburst;
  logic                        m_axi_arlock;
  logic  [                3:0] m_axi_arcache;
  logic  [                2:0] m_axi_arprot;
  logic                        m_axi_arvalid;
  logic                        m_axi_rready;

  dgv_dma_flat #(
      .NumReadClients (NumReadClients),
      .NumWriteClients(NumWriteClients),
      .TagWidth       (TagWidth)
  ) u_dma (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_req_valid (rd_req_valid),
      .rd_req_ready (rd_req_ready),
      .rd_req_addr  (rd_addr),
      .rd_req_beats (rd_req_beats),
      .rd_req_tag   (rd_req_tag),
      .rd_data_valid(rd_data_valid),
      .rd_data      (rd_data),
      .rd_data_last (rd_data_last),
      .rd_data_tag  (rd_data_tag),
      .rd_stop      (rd_stop),
      .rd_flush     (rd_flush),
      .rd_error     (rd_error),
      .rd_idle      (rd_idle),
      .wr_req_valid (wr_req_valid),
      .wr_req_ready (wr_req_ready),
      .wr_req_addr  (wr_addr),
      .wr_req_beats (wr_req_beats),
      .wr_req_tag   (wr_req_tag),
      .wr_data_valid(wr_data_valid),
      .wr_data_ready(wr_data_ready),
      .wr_data      (wr_data_low),
      .wr_strb      (wr_strb_low),
      .wr_data_last (wr_data_last),
      .wr_done_valid(wr_done_valid),
      .wr_done_tag  (wr_done_tag),
      .wr_stop      (wr_stop),
      .wr_flush     (wr_flush),
      .wr_error     (wr_error),
      .wr_idle      (wr_idle),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (rdata_low),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The client and AXI rules that the DMA checkers state are taken as
  // assumptions by the proof script. The rules below add what those checkers
  // leave to the testbench.
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // The checkers start one cycle after reset, so their rules hold from then
  // on and the inputs are quiet in that cycle
  logic reset_released;
  logic rst_n_q;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
  end

  assign reset_released = rst_n && !rst_n_q;

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    if (reset_released) begin
      assume (rd_req_valid == '0 && !rd_flush && !m_axi_rvalid);
      assume (wr_req_valid == '0 && wr_data_valid == '0 && !wr_flush && !m_axi_bvalid);
    end
  end

  // Each write client sends requests of one length, and a beat is its last
  // exactly when it completes that many. A flush starts the clients afresh
  // once it has emptied the write DMA's buffers.
  for (genvar index = 0; index < NumWriteClients; index++) begin : g_write_client
    logic [4:0] beats_sent;
    logic [4:0] burst_beats_q;

    always_ff @(posedge clk) begin
      burst_beats_q <= burst_beats[index];
      if (!u_dma.u_wdma.buffer_rst_n) begin
        beats_sent <= '0;
      end else if (wr_data_valid[index] && wr_data_ready[index]) begin
        beats_sent <= wr_data_last[index] ? 5'd0 : beats_sent + 5'd1;
      end
    end

    always_comb begin
      assume (first_cycle || burst_beats[index] == burst_beats_q);
      assume (burst_beats[index] >= 5'd1 && burst_beats[index] <= 5'(MaxBurstBeats));
      assume (wr_req_beats[index] == burst_beats[index]);
      assume (wr_data_last[index] == (beats_sent + 5'd1 == burst_beats[index]));
    end
  end

  // The scheduler holds flush until the write DMA is idle, and the write
  // clients, flushed with it, send nothing meanwhile and start afresh
  logic wr_flush_q;
  logic wr_idle_q;

  always_ff @(posedge clk) begin
    wr_flush_q <= rst_n && wr_flush;
    wr_idle_q  <= wr_idle;
  end

  always_comb begin
    if (rst_n && wr_flush_q && !wr_flush) begin
      assume (wr_idle_q);
    end
    if (wr_flush) begin
      assume (wr_data_valid == '0);
    end
  end

  // A write response follows the AW and the last W beat of its write. The
  // counts are kept as differences, so that they stay small in an unbounded
  // proof.
  logic signed [5:0] aw_open;
  logic signed [5:0] w_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open <= '0;
      w_open  <= '0;
    end else begin
      aw_open <= aw_open + 6'(m_axi_awvalid && m_axi_awready) - 6'(m_axi_bvalid && m_axi_bready);
      w_open  <= w_open + 6'(m_axi_wvalid && m_axi_wready && m_axi_wlast)
          - 6'(m_axi_bvalid && m_axi_bready);
    end
  end

  always_comb begin
    if (m_axi_bvalid) begin
      assume (aw_open > 6'sd0 && w_open > 6'sd0);
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  // State that outlives the depth of an induction step and that the checkers
  // cannot see, so that the read DMA and hazard proofs close by k-induction
  localparam int BeatIndexWidth = DmaBeatIndexWidth;

  // Requests waiting for AR end in their own page
  for (genvar index = 0; index < NumReadClients; index++) begin : g_pending
    dma_read_request_t [1:0] entries;
    logic              [1:0] entry_valid;

    assign entries[0] = u_dma.u_rdma.g_client_request[index].head_q;
    assign entries[1] = u_dma.u_rdma.g_client_request[index].spare_q;
    assign entry_valid[0] = u_dma.u_rdma.g_client_request[index].head_valid_q;
    assign entry_valid[1] = u_dma.u_rdma.g_client_request[index].spare_valid_q;

    for (genvar entry = 0; entry < 2; entry++) begin : g_entry
      always_comb begin
        if (rst_n && entry_valid[entry]) begin
          i_pending_range :
          assert (entries[entry].last == entries[entry].first + BeatIndexWidth'(entries[entry].len)
              && 32'(entries[entry].first) + 32'(entries[entry].len) < 32'(1 << BeatIndexWidth));
        end
      end
    end
  end

  // A checker that has not settled sees its unit as reset left it, because
  // the unit was in reset in the cycle before
  always_comb begin
    if (!first_cycle) begin
      i_settled :
      assert (u_dma.u_rdma.u_checker.settled == rst_n_q
          && u_dma.u_wdma.u_checker.settled == rst_n_q);
    end
    if (rst_n && !u_dma.u_rdma.u_checker.settled) begin
      i_read_reset :
      assert (u_dma.u_rdma.slot_busy == '0 && !u_dma.u_rdma.ar_valid_q
          && !u_dma.u_rdma.r_valid_q && u_dma.u_rdma.out_valid_q == '0
          && u_dma.u_rdma.u_checker.outstanding == '0);
    end
    if (rst_n && !u_dma.u_wdma.u_checker.settled) begin
      i_write_reset :
      assert (u_dma.u_wdma.table_valid == '0 && u_dma.u_wdma.table_issued == '0
          && u_dma.u_wdma.head_q == '0 && u_dma.u_wdma.tail_q == '0 && !u_dma.u_wdma.p_valid_q
          && !u_dma.u_wdma.aw_valid_q && !u_dma.u_wdma.b_valid_q && !u_dma.u_wdma.w_active_q
          && !u_dma.u_wdma.w_valid_q && u_dma.u_wdma.w_next_q == '0
          && u_dma.u_wdma.done_valid_q == '0 && aw_open == '0 && w_open == '0);
    end
  end

`ifdef WDMA_PROPS
  always_comb begin
    if (!first_cycle) begin
      i_write_props_settled : assert (u_dma.u_wdma.u_props.settled == rst_n_q);
    end
  end
`endif

  // The FIFOs state their own reset state. A beat buffer that has not settled
  // also has no complete request counted.
  for (genvar index = 0; index < NumWriteClients; index++) begin : g_buffer_reset
    always_comb begin
      if (rst_n && !u_dma.u_wdma.g_client[index].u_beats.u_checker.settled) begin
        i_complete_reset : assert (u_dma.u_wdma.g_client[index].complete_q == '0);
      end
      if (rst_n && !u_dma.u_wdma.u_checker.settled) begin
        i_buffer_settled :
        assert (!u_dma.u_wdma.g_client[index].u_requests.u_checker.settled
            && !u_dma.u_wdma.g_client[index].u_beats.u_checker.settled);
      end
    end
  end

  // The write waiting for AW is the newest in the table and has its range
  logic [3:0] newest_slot;

  assign newest_slot = u_dma.u_wdma.tail_q[3:0] - 4'd1;

  always_comb begin
    if (rst_n && u_dma.u_wdma.p_valid_q) begin
      i_write_waiting :
      assert (u_dma.u_wdma.p_slot_q == newest_slot
          && (!u_dma.u_wdma.table_valid[newest_slot]
          || !u_dma.u_wdma.table_issued[newest_slot]
          && u_dma.u_wdma.table_page[newest_slot] == u_dma.u_wdma.p_request_q.page
          && u_dma.u_wdma.table_first[newest_slot] == u_dma.u_wdma.p_request_q.first
          && u_dma.u_wdma.table_last[newest_slot] == u_dma.u_wdma.p_request_q.last));
    end
  end

  // The port counts of the environment against the write table and the W
  // stream. From the head the table holds the write whose B response was
  // taken, the writes open on the port, the AW register and the write waiting
  // for AW, and the W stream has started the writes up to w_next_q.
  logic [4:0] write_entries;
  logic [4:0] write_started;
  int         w_ended;

  assign write_entries = u_dma.u_wdma.tail_q - u_dma.u_wdma.head_q;
  assign write_started = u_dma.u_wdma.w_next_q - u_dma.u_wdma.head_q;
  assign w_ended = int'(write_started) - int'(u_dma.u_wdma.w_active_q)
      - int'(u_dma.u_wdma.w_valid_q && u_dma.u_wdma.w_last_q) - int'(u_dma.u_wdma.b_valid_q);

  always_comb begin
    if (rst_n) begin
      i_write_open :
      assert (int'(aw_open) == int'(write_entries) - int'(u_dma.u_wdma.b_valid_q)
          - int'(u_dma.u_wdma.aw_valid_q) - int'(u_dma.u_wdma.p_valid_q)
          && int'(w_open) == w_ended && w_ended >= 0);
    end
  end

  // Every request, table entry and burst of a write client has the client's
  // length, and its buffered beats make whole bursts for the requests whose
  // last beat has come, and the beats sent of the next
  for (genvar index = 0; index < NumWriteClients; index++) begin : g_write_beats
    localparam int ClientWidth = (NumWriteClients > 1) ? $clog2(NumWriteClients) : 1;

    logic [3:0] len;
    logic       lengths;

    assign len = 4'(burst_beats[index] - 5'd1);

    always_comb begin
      logic [1:0] position;

      lengths = 1'b1;
      for (int entry = 0; entry < 4; entry++) begin
        position = 2'(entry) - u_dma.u_wdma.g_client[index].u_requests.read_pointer;
        if (3'(position) < u_dma.u_wdma.g_client[index].u_requests.count
            && dma_write_request_t'(u_dma.u_wdma.g_client[index].u_requests.storage[entry]).len
            != len) begin
          lengths = 1'b0;
        end
      end
      for (int slot = 0; slot < 16; slot++) begin
        if (u_dma.u_wdma.table_valid[slot] && u_dma.u_wdma.table_client[slot] == ClientWidth'(index)
            && u_dma.u_wdma.table_len[slot] != len) begin
          lengths = 1'b0;
        end
      end
      if (u_dma.u_wdma.w_active_q && u_dma.u_wdma.w_select_q[index]
          && u_dma.u_wdma.w_len_q != len) begin
        lengths = 1'b0;
      end
    end

    always_comb begin
      if (rst_n && !first_cycle) begin
        i_write_lengths : assert (lengths);
        i_write_beats :
        assert (g_write_client[index].beats_sent < burst_beats[index]
            && u_dma.u_wdma.u_checker.g_queue[index].unselected_beats
            == int'(10'(burst_beats[index]) * 10'(u_dma.u_wdma.g_client[index].complete_q))
            + int'(g_write_client[index].beats_sent));
      end
    end
  end

`ifdef DMA_PROPS
  // ---------------------------------------------------------------------------
  // Invariants of the memory-port hazard proof
  // ---------------------------------------------------------------------------
  // Write requests waiting for selection end in their own page, so that
  // every table entry does
  for (genvar index = 0; index < NumWriteClients; index++) begin : g_requests
    for (genvar entry = 0; entry < 4; entry++) begin : g_entry
      dma_write_request_t       request;
      logic               [1:0] position;

      assign request  = u_dma.u_wdma.g_client[index].u_requests.storage[entry];
      assign position = 2'(entry) - u_dma.u_wdma.g_client[index].u_requests.read_pointer;

      always_comb begin
        if (rst_n && (3'(position) < u_dma.u_wdma.g_client[index].u_requests.count)) begin
          i_request_range :
          assert (request.last == request.first + BeatIndexWidth'(request.len)
              && 32'(request.first) + 32'(request.len) < 32'(1 << BeatIndexWidth));
        end
      end
    end
  end

  // The write table holds the writes from selection to B response in AW
  // order. Every entry but the one waiting for AW is issued, the AW register
  // holds the newest issued entry, and the write that the memory-port checker
  // tracks is the entry as many places behind the head as responses are ahead
  // of it.
  localparam int OpenBits = $clog2(MaxWritesInFlight + 2) + 1;

  logic [ 4:0] entries;
  logic [ 4:0] issued_entries;
  logic [ 3:0] aw_slot;
  logic [ 3:0] tracked_slot;
  logic [15:0] waiting_mask;
  logic [15:0] entry_mask;

  assign entries = u_dma.u_wdma.tail_q - u_dma.u_wdma.head_q;
  assign issued_entries = entries - 5'(u_dma.u_wdma.p_valid_q);
  assign aw_slot = u_dma.u_wdma.head_q[3:0] + 4'(u_dma.u_dma_props.writes_open)
      + 4'(u_dma.u_wdma.b_valid_q);
  assign tracked_slot = u_dma.u_wdma.head_q[3:0] + 4'(u_dma.u_dma_props.ahead)
      + 4'(u_dma.u_wdma.b_valid_q);
  assign waiting_mask = u_dma.u_wdma.p_valid_q ? 16'(1) << u_dma.u_wdma.p_slot_q : '0;

  for (genvar slot = 0; slot < 16; slot++) begin : g_table
    logic [3:0] position;

    assign position = 4'(slot) - u_dma.u_wdma.head_q[3:0];
    assign entry_mask[slot] = 5'(position) < entries;

    always_comb begin
      if (rst_n && entry_mask[slot]) begin
        i_table_range :
        assert (u_dma.u_wdma.table_last[slot]
            == u_dma.u_wdma.table_first[slot] + BeatIndexWidth'(u_dma.u_wdma.table_len[slot])
            && 32'(u_dma.u_wdma.table_first[slot]) + 32'(u_dma.u_wdma.table_len[slot])
            < 32'(1 << BeatIndexWidth));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      i_table_entries :
      assert (entries <= 5'd16 && u_dma.u_wdma.table_valid == entry_mask
          && u_dma.u_wdma.table_issued == (entry_mask & ~waiting_mask)
          && (!u_dma.u_wdma.p_valid_q || entries != '0));
      i_table_open :
      assert (!u_dma.u_dma_props.writes_open[OpenBits-1]
          && 32'(u_dma.u_dma_props.writes_open) + 32'(u_dma.u_wdma.aw_valid_q)
          + 32'(u_dma.u_wdma.b_valid_q) == 32'(issued_entries)
          && OpenBits'(aw_open) == u_dma.u_dma_props.writes_open
          && (!u_dma.u_dma_props.aw_waiting || u_dma.u_wdma.aw_valid_q));
      if (u_dma.u_wdma.aw_valid_q) begin
        i_aw_entry :
        assert (u_dma.u_wdma.table_page[aw_slot] == u_dma.u_wdma.aw_page_q
            && u_dma.u_wdma.table_first[aw_slot] == u_dma.u_wdma.aw_first_q
            && u_dma.u_wdma.table_len[aw_slot] == u_dma.u_wdma.aw_len_q);
      end
      if (u_dma.u_wdma.p_valid_q) begin
        i_waiting_len :
        assert (u_dma.u_wdma.table_len[u_dma.u_wdma.p_slot_q] == u_dma.u_wdma.p_request_q.len);
      end
      if (u_dma.u_dma_props.tracking) begin
        i_tracked_entry :
        assert ((u_dma.u_dma_props.ahead < u_dma.u_dma_props.writes_open
            || u_dma.u_wdma.aw_valid_q) && u_dma.u_wdma.table_issued[tracked_slot]
            && u_dma.u_dma_props.tracked.page == u_dma.u_wdma.table_page[tracked_slot]
            && u_dma.u_dma_props.tracked.first == {1'b0, u_dma.u_wdma.table_first[tracked_slot]}
            && u_dma.u_dma_props.tracked.last == {1'b0, u_dma.u_wdma.table_last[tracked_slot]});
      end
    end
  end

  always_comb begin
    if (!first_cycle) begin
      i_props_settled : assert (u_dma.u_dma_props.settled == rst_n_q);
    end
    if (rst_n && !u_dma.u_dma_props.settled) begin
      i_props_reset :
      assert (u_dma.u_dma_props.writes_open == '0 && !u_dma.u_dma_props.tracking
          && !u_dma.u_dma_props.aw_waiting);
    end
  end
`endif

endmodule
