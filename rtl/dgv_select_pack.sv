// =============================================================================
// dgv_select_pack.sv  Transpose buffers and map writes
// =============================================================================

// Results arrive by node, two columns at a time, and leave by row. Columns
// are grouped in chunks of eight (x / 8), each held in one of two buffers.
// A node claims the buffer that holds its chunk, or a free one, when it
// leaves the queue, and the first claim takes the tile's rows and core into
// the buffer, so the next tile can fill a buffer while the last one of this
// tile drains. A buffer writes once every core node of its chunk is in: one
// beat per row and map, with the bytes of the core columns enabled. Buffers
// drain in the order they filled.
module dgv_select_pack
  import dgv_pkg::*;
#(
    parameter int TagWidth = 8
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Tile of the claims
    input logic                        tile_id,
    input out_kind_e                   out_kind,
    input logic      [     XWidth-1:0] core_x0,
    input logic      [     XWidth-1:0] core_x1,
    input logic      [     YWidth-1:0] core_y0,
    input logic      [     YWidth-1:0] core_y1,
    input logic      [     YWidth-1:0] tile_y0,
    input addr_t                       disp_row,
    input logic      [StrideWidth-1:0] disp_stride,
    input addr_t                       conf_row,
    input logic      [StrideWidth-1:0] conf_stride,

    // Claims by nodes leaving the queue
    input  logic              claim_valid,
    input  logic [XWidth-4:0] claim_chunk,
    output logic              claim_ok,
    output logic              claim_buffer,

    // Results, with the buffer their node claimed
    input logic                    result_valid,
    input logic                    result_buffer,
    input logic [             2:0] result_column,
    input logic [      YWidth-1:0] result_y,
    input logic [DispOutWidth-1:0] result_disp,
    input logic [   ConfWidth-1:0] result_conf,
    input logic [   SeedWidth-1:0] result_seed,

    // Write DMA client
    output logic                     req_valid,
    input  logic                     req_ready,
    output addr_t                    req_addr,
    output logic  [             4:0] req_beats,
    output logic  [    TagWidth-1:0] req_tag,
    output logic                     data_valid,
    input  logic                     data_ready,
    output logic  [AxiDataWidth-1:0] data,
    output logic  [AxiStrbWidth-1:0] strb,
    output logic                     data_last,
    input  logic                     done_valid,

    // Buffers still held by each tile, and writes issued and acknowledged,
    // counted modulo 2^CountWidth
    output logic [           1:0] tile_open,
    output logic [CountWidth-1:0] writes_issued,
    output logic [CountWidth-1:0] writes_done,
    output logic                  idle
);

  localparam int Columns = 8;
  localparam int ColumnBits = 3;
  localparam int ChunkWidth = XWidth - ColumnBits;
  localparam int LaneWidth = $clog2(NumPe);
  localparam int EntryWidth = DispOutWidth + ConfWidth;
  localparam int AddrBits = LaneWidth + 1;
  localparam int NodeCount = $clog2(NumPe * Columns + 1);
  localparam int FifoDepth = 4;
  localparam int CreditWidth = $clog2(FifoDepth + 1);
  localparam int BeatAddrBits = $clog2(BeatBytes);
  localparam int AddrSplit = 20;
  localparam int HighWidth = AddrWidth - AddrSplit;

  typedef enum logic [1:0] {
    BufferFree,
    BufferFilling,
    BufferFlushing
  } buffer_e;

  // What a buffer needs to drain, taken from its tile at the first claim
  typedef struct packed {
    logic                   tile_id;
    logic                   seeds;
    logic [Columns-1:0]     columns;
    logic [YWidth-1:0]      first_row;
    logic [YWidth-1:0]      last_row;
    logic [YWidth-1:0]      tile_y0;
    addr_t                  disp_addr;
    logic [StrideWidth-1:0] disp_stride;
    addr_t                  conf_addr;
    logic [StrideWidth-1:0] conf_stride;
  } context_t;

  // ---------------------------------------------------------------------------
  // Buffer states
  // ---------------------------------------------------------------------------
  buffer_e                   buffer_q         [2];
  logic     [ChunkWidth-1:0] chunk_q          [2];
  logic     [ NodeCount-1:0] expected_q       [2];
  logic     [ NodeCount-1:0] written_q        [2];
  context_t                  context_q        [2];
  logic                      older_q;
  logic     [           1:0] offset_due_q;
  logic     [           1:0] holds_chunk;
  logic                      claim_side;
  logic                      result_side;
  logic     [  ColumnBits:0] claim_columns;
  logic     [   Columns-1:0] claim_mask;
  logic     [   LaneWidth:0] core_rows;
  logic     [    XWidth-1:0] chunk_x;
  logic                      flush_start;
  logic                      flush_side;
  logic                      flush_end;
  logic                      writer_busy_q;
  logic                      writer_side_q;
  logic     [           1:0] becomes_flushing;

  // The buffer that fills with the chunk, else a free one
  for (genvar side = 0; side < 2; side++) begin : g_holds
    assign holds_chunk[side] = buffer_q[side] == BufferFilling && chunk_q[side] == claim_chunk
                             && context_q[side].tile_id == tile_id;
  end

  assign claim_side   = holds_chunk[1] || (!holds_chunk[0] && buffer_q[0] != BufferFree);
  assign claim_ok     = holds_chunk[claim_side] || buffer_q[claim_side] == BufferFree;
  assign claim_buffer = claim_side;
  assign result_side  = result_buffer;
  assign core_rows    = (LaneWidth + 1)'(core_y1 - core_y0) + 1'b1;
  assign chunk_x      = {claim_chunk, ColumnBits'(0)};

  // Core columns of the chunk being claimed
  always_comb begin
    logic [XWidth-1:0] first_column;
    logic [XWidth-1:0] last_column;
    first_column = chunk_x;
    last_column  = chunk_x + XWidth'(Columns - 1);
    if (core_x0 > first_column) first_column = core_x0;
    if (core_x1 < last_column) last_column = core_x1;
    claim_columns = (ColumnBits + 1)'(last_column - first_column) + 1'b1;
    for (int column = 0; column < Columns; column++) begin
      claim_mask[column] = (chunk_x + XWidth'(column) >= core_x0)
                         && (chunk_x + XWidth'(column) <= core_x1);
    end
  end

  // The writer takes the buffer that filled first
  always_comb begin
    for (int side = 0; side < 2; side++) begin
      becomes_flushing[side] = buffer_q[side] == BufferFilling
                             && written_q[side] == expected_q[side];
    end
  end

  assign flush_side = (buffer_q[0] == BufferFlushing && buffer_q[1] == BufferFlushing)
                    ? older_q : (buffer_q[1] == BufferFlushing);
  assign flush_start = !writer_busy_q
                     && (buffer_q[0] == BufferFlushing || buffer_q[1] == BufferFlushing);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      buffer_q[0] <= BufferFree;
      buffer_q[1] <= BufferFree;
      older_q     <= 1'b0;
    end else begin
      // A buffer that fills while the other waits is the younger one
      if (becomes_flushing[0] && buffer_q[1] != BufferFlushing) older_q <= 1'b0;
      if (becomes_flushing[1] && buffer_q[0] != BufferFlushing) older_q <= 1'b1;
      for (int side = 0; side < 2; side++) begin
        unique case (buffer_q[side])
          BufferFree: begin
            if (claim_valid && claim_side == side[0]) begin
              buffer_q[side] <= BufferFilling;
            end
          end
          BufferFilling: begin
            if (becomes_flushing[side]) begin
              buffer_q[side] <= BufferFlushing;
            end
          end
          BufferFlushing: begin
            if (flush_end && writer_side_q == side[0]) begin
              buffer_q[side] <= BufferFree;
            end
          end
          default: begin
            buffer_q[side] <= BufferFree;
          end
        endcase
      end
    end
  end

  // A free buffer takes the fields of the node at the queue's head in every
  // cycle, so that the claim decides only the buffer state and no load
  // enables. The chunk's offset is added to the row addresses in the cycle
  // after the claim, which keeps a 40-bit carry chain off the queue's head.
  // The writer reads them no earlier than a divider latency later.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      offset_due_q <= '0;
    end else begin
      for (int side = 0; side < 2; side++) begin
        offset_due_q[side] <= buffer_q[side] == BufferFree && claim_valid && claim_side == side[0];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int side = 0; side < 2; side++) begin
      if (offset_due_q[side]) begin
        context_q[side].disp_addr <= context_q[side].disp_addr
                                   + (addr_t'(chunk_q[side]) << (ColumnBits + 1));
        context_q[side].conf_addr <= context_q[side].conf_addr
                                   + (addr_t'(chunk_q[side]) << ColumnBits);
      end
      if (buffer_q[side] == BufferFree) begin
        chunk_q[side]               <= claim_chunk;
        expected_q[side]            <= NodeCount'(claim_columns * core_rows);
        written_q[side]             <= '0;
        context_q[side].tile_id     <= tile_id;
        context_q[side].seeds       <= (out_kind == OutSeed);
        context_q[side].columns     <= claim_mask;
        context_q[side].first_row   <= core_y0;
        context_q[side].last_row    <= core_y1;
        context_q[side].tile_y0     <= tile_y0;
        context_q[side].disp_addr   <= disp_row;
        context_q[side].disp_stride <= disp_stride;
        context_q[side].conf_addr   <= conf_row;
        context_q[side].conf_stride <= conf_stride;
      end else if (result_valid && result_side == side[0]) begin
        written_q[side] <= written_q[side] + 1'b1;
      end
    end
  end

  for (genvar side = 0; side < 2; side++) begin : g_open
    assign tile_open[side] = (buffer_q[0] != BufferFree && context_q[0].tile_id == side[0])
                          || (buffer_q[1] != BufferFree && context_q[1].tile_id == side[0]);
  end

  // ---------------------------------------------------------------------------
  // Storage: one bank per column of a chunk, addressed by side and lane
  // ---------------------------------------------------------------------------
  logic [   Columns-1:0]                 bank_write;
  logic [  AddrBits-1:0]                 write_address;
  logic [EntryWidth-1:0]                 write_entry;
  logic                                  bank_read;
  logic [  AddrBits-1:0]                 read_address;
  logic [   Columns-1:0][EntryWidth-1:0] read_entry;

  assign write_address = {result_side, LaneWidth'(result_y - context_q[result_side].tile_y0)};
  assign write_entry   = {result_disp, context_q[result_side].seeds ? result_seed : result_conf};

  for (genvar column = 0; column < Columns; column++) begin : g_bank
    assign bank_write[column] = result_valid && result_column == ColumnBits'(column);

    dgv_ram_1r1w #(
        .Width(EntryWidth),
        .Depth(2 * NumPe)
    ) u_bank (
        .clk       (clk),
        .write_en  (bank_write[column]),
        .write_addr(write_address),
        .write_data(write_entry),
        .write_mask('1),
        .read_en   (bank_read),
        .read_addr (read_address),
        .read_data (read_entry[column])
    );
  end

  // ---------------------------------------------------------------------------
  // Writer
  // ---------------------------------------------------------------------------
  // Walks the core rows of the buffer; each row gives a disparity item and a
  // confidence item, or one seed item. Items read the row in the cycle they
  // are issued and leave as a request and a data beat one cycle later.
  context_t                   writer_q;
  logic     [     YWidth-1:0] row_q;
  logic                       second_item_q;
  logic                       issue;
  logic                       issue_conf;
  logic                       last_item;
  logic     [CreditWidth-1:0] req_credit_q;
  logic     [CreditWidth-1:0] data_credit_q;
  logic                       disp_carry_q;
  logic                       conf_carry_q;
  logic     [  HighWidth-1:0] disp_high;
  logic     [  HighWidth-1:0] conf_high;
  addr_t                      item_addr;
  logic                       pending_q;
  logic                       pending_conf_q;
  addr_t                      pending_addr_q;
  logic     [    Columns-1:0] pending_columns_q;
  logic                       req_pop;
  logic                       data_pop;

  assign issue_conf   = writer_q.seeds || second_item_q;
  assign last_item    = (row_q == writer_q.last_row) && issue_conf;
  assign issue        = writer_busy_q && (req_credit_q != '0) && (data_credit_q != '0);
  assign flush_end    = issue && last_item;
  assign bank_read    = issue;
  assign read_address = {writer_side_q, LaneWidth'(row_q - writer_q.tile_y0)};

  // The row step adds the stride in two halves, and the carry out of the low
  // half is kept apart until the next step or item takes it
  assign disp_high    = writer_q.disp_addr[AddrWidth-1-:HighWidth] + HighWidth'(disp_carry_q);
  assign conf_high    = writer_q.conf_addr[AddrWidth-1-:HighWidth] + HighWidth'(conf_carry_q);

  always_comb begin
    item_addr = issue_conf ? {conf_high, writer_q.conf_addr[AddrSplit-1:0]}
                           : {disp_high, writer_q.disp_addr[AddrSplit-1:0]};
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      writer_busy_q <= 1'b0;
      pending_q     <= 1'b0;
    end else begin
      pending_q <= issue;
      if (flush_start) begin
        writer_busy_q <= 1'b1;
      end else if (flush_end) begin
        writer_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flush_start) begin
      writer_side_q <= flush_side;
      writer_q      <= context_q[flush_side];
      disp_carry_q  <= 1'b0;
      conf_carry_q  <= 1'b0;
      row_q         <= context_q[flush_side].first_row;
      second_item_q <= 1'b0;
    end else if (issue) begin
      if (issue_conf) begin
        {disp_carry_q, writer_q.disp_addr[AddrSplit-1:0]} <=
            (AddrSplit + 1)'(writer_q.disp_addr[AddrSplit-1:0])
            + (AddrSplit + 1)'(writer_q.disp_stride[AddrSplit-1:0]);
        {conf_carry_q, writer_q.conf_addr[AddrSplit-1:0]} <=
            (AddrSplit + 1)'(writer_q.conf_addr[AddrSplit-1:0])
            + (AddrSplit + 1)'(writer_q.conf_stride[AddrSplit-1:0]);

        writer_q.disp_addr[AddrWidth-1-:HighWidth] <= writer_q.disp_addr[AddrWidth-1-:HighWidth]
            + HighWidth'(writer_q.disp_stride[StrideWidth-1:AddrSplit]) + HighWidth'(disp_carry_q);
        writer_q.conf_addr[AddrWidth-1-:HighWidth] <= writer_q.conf_addr[AddrWidth-1-:HighWidth]
            + HighWidth'(writer_q.conf_stride[StrideWidth-1:AddrSplit]) + HighWidth'(conf_carry_q);

        row_q <= row_q + 1'b1;
        second_item_q <= 1'b0;
      end else begin
        second_item_q <= 1'b1;
      end
    end
    if (issue) begin
      pending_conf_q    <= issue_conf;
      pending_addr_q    <= item_addr;
      pending_columns_q <= writer_q.columns;
    end
  end

  // Credits count free FIFO entries less the item in flight
  assign req_pop  = req_valid && req_ready;
  assign data_pop = data_valid && data_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      req_credit_q  <= CreditWidth'(FifoDepth);
      data_credit_q <= CreditWidth'(FifoDepth);
    end else begin
      req_credit_q  <= req_credit_q - CreditWidth'(issue) + CreditWidth'(req_pop);
      data_credit_q <= data_credit_q - CreditWidth'(issue) + CreditWidth'(data_pop);
    end
  end

  // Beat of the pending item; a confidence or seed row of eight bytes fills
  // one half of its beat
  logic [AxiDataWidth-1:0] beat_data;
  logic [AxiStrbWidth-1:0] beat_strb;

  always_comb begin
    int offset;
    beat_data = '0;
    beat_strb = '0;
    offset    = pending_addr_q[BeatAddrBits-1] ? Columns : 0;
    for (int column = 0; column < Columns; column++) begin
      if (!pending_conf_q) begin
        beat_data[column*DispOutWidth+:DispOutWidth] = read_entry[column][EntryWidth-1-:DispOutWidth];
        beat_strb[column*2+:2] = {2{pending_columns_q[column]}};
      end else begin
        beat_data[(column+offset)*8+:8] = read_entry[column][ConfWidth-1:0];
        beat_strb[column+offset]        = pending_columns_q[column];
      end
    end
  end

  // The credits keep both FIFOs from filling
  logic  req_empty;
  logic  unused_req_full;
  logic  data_empty;
  logic  unused_data_full;
  addr_t req_head;

  dgv_fifo #(
      .Width(AddrWidth),
      .Depth(FifoDepth)
  ) u_requests (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .push     (pending_q),
      .push_data({pending_addr_q[AddrWidth-1:BeatAddrBits], BeatAddrBits'(0)}),
      .pop      (req_pop),
      .pop_data (req_head),
      .empty    (req_empty),
      .full     (unused_req_full)
  );

  dgv_fifo #(
      .Width(AxiDataWidth + AxiStrbWidth),
      .Depth(FifoDepth)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .push     (pending_q),
      .push_data({beat_data, beat_strb}),
      .pop      (data_pop),
      .pop_data ({data, strb}),
      .empty    (data_empty),
      .full     (unused_data_full)
  );

  assign req_valid  = !req_empty;
  assign req_addr   = req_head;
  assign req_beats  = 5'd1;
  assign req_tag    = '0;
  assign data_valid = !data_empty;
  assign data_last  = 1'b1;

  // ---------------------------------------------------------------------------
  // Write counts
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      writes_issued <= '0;
      writes_done   <= '0;
    end else begin
      writes_issued <= writes_issued + CountWidth'(issue);
      writes_done   <= writes_done + CountWidth'(done_valid);
    end
  end

  // Drain fields the writer copies but does not read
  logic unused_writer;
  assign unused_writer = ^{writer_q.tile_id, writer_q.first_row};

  assign idle = buffer_q[0] == BufferFree && buffer_q[1] == BufferFree && !pending_q
              && req_empty && data_empty;

endmodule
