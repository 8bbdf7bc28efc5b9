// =============================================================================
// dgv_post_writer.sv
// Final map writer of the post-pass
// =============================================================================

// Pixel groups are packed into disparity beats (8 pixels) and confidence
// beats (16 pixels). A burst closes after 16 beats, at a 4 KB boundary or at
// the end of a row, and is requested only once all its beats are buffered.
// Row starts are 16-byte aligned, so the strobes of a beat are always a run
// of low bytes.
module dgv_post_writer
  import dgv_pkg::*;
#(
    parameter int Lanes = 4,
    parameter int BeatDepth = 32,
    localparam int GroupWidth = $clog2(Lanes + 1)
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    // Job setup, one cycle; the bases and strides are stable from then on
    input  logic                                                start,
    input  logic                                                epoch,
    input  addr_t                                               disp_base,
    input  logic            [StrideWidth-1:0]                   disp_stride,
    input  addr_t                                               conf_base,
    input  logic            [StrideWidth-1:0]                   conf_stride,
    // No new requests while the pass is not running; bursts already taken
    // are still sent, and the rest waits for the next start to clear it
    input  logic                                                hold,
    // Pixel groups in raster order
    input  logic                                                in_valid,
    output logic                                                in_ready,
    input  logic            [      Lanes-1:0][DispOutWidth-1:0] in_disp,
    input  logic            [      Lanes-1:0][   ConfWidth-1:0] in_conf,
    input  logic            [ GroupWidth-1:0]                   in_count,
    input  logic                                                in_row_last,
    input  logic                                                in_frame_last,
    // Write DMA
           dgv_wr_if.client                                     wr,
    // Every beat sent and every response back after the frame's last group
    output logic                                                finished,
    // No burst taken by the DMA waits for beats
    output logic                                                drained
);

  localparam int TagWidth = wr.TagWidth;
  localparam int Streams = 2;
  localparam int DispStream = 0;
  localparam int ConfStream = 1;
  localparam int BeatShift = $clog2(BeatBytes);
  localparam int PageShift = 12;
  localparam int BurstWidth = $clog2(MaxBurstBeats + 1);
  localparam int PixelsPerBeat[Streams] = '{BeatBytes / 2, BeatBytes};
  localparam int PositionWidth = $clog2(BeatBytes);
  localparam int SendDepth = 4;
  localparam int RequestDepth = 4;
  localparam int OutstandingWidth = 8;

  typedef logic [AddrWidth-1:BeatShift] beat_addr_t;

  // Bases and strides are multiples of 16 bytes
  logic unused_offsets;

  assign unused_offsets = ^{disp_base[BeatShift-1:0], disp_stride[BeatShift-1:0],
                            conf_base[BeatShift-1:0], conf_stride[BeatShift-1:0]};

  typedef struct packed {
    logic [AxiDataWidth-1:0]  data;
    logic [PositionWidth-1:0] last_byte;
  } beat_t;

  typedef struct packed {
    beat_addr_t            addr;
    logic [BurstWidth-1:0] beats;
  } burst_t;

  typedef struct packed {
    logic                  stream;
    logic [BurstWidth-1:0] beats;
  } send_t;

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  // Packing and burst cutting start from this register, so that the paths
  // into the beat and request buffers begin at flops.
  typedef struct packed {
    logic [Lanes-1:0][DispOutWidth-1:0] disp;
    logic [Lanes-1:0][ConfWidth-1:0]    conf;
    logic [GroupWidth-1:0]              count;
    logic                               row_last;
    logic                               frame_last;
  } group_t;

  logic   group_valid;
  group_t group;
  logic   room;
  logic   accept;

  assign in_ready = !group_valid || room;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      group_valid <= 1'b0;
    end else if (in_ready) begin
      group_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      group <= '{
          disp: in_disp,
          conf: in_conf,
          count: in_count,
          row_last: in_row_last,
          frame_last: in_frame_last
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Column position
  // ---------------------------------------------------------------------------
  logic [PositionWidth-1:0] column;
  logic                     frame_seen;

  assign accept = group_valid && room;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      column     <= '0;
      frame_seen <= 1'b0;
    end else if (accept) begin
      column <= group.row_last ? '0 : column + PositionWidth'(group.count);
      if (group.frame_last) begin
        frame_seen <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Beat packing and burst cutting, one lane per map
  // ---------------------------------------------------------------------------
  logic   [Streams-1:0] beat_full;
  logic   [Streams-1:0] request_full;
  beat_t  [Streams-1:0] beat_head;
  logic   [Streams-1:0] beat_empty;
  logic   [Streams-1:0] beat_idle;
  logic   [Streams-1:0] beat_pop;
  burst_t [Streams-1:0] request_head;
  logic   [Streams-1:0] request_empty;
  logic   [Streams-1:0] request_idle;
  logic   [Streams-1:0] request_pop;

  assign room = (beat_full == '0) && (request_full == '0);

  for (genvar stream = 0; stream < Streams; stream++) begin : g_stream
    localparam int Pixels = PixelsPerBeat[stream];
    localparam int PixelBits = (stream == DispStream) ? DispOutWidth : ConfWidth;
    localparam int PixelBytes = PixelBits / 8;
    localparam int SlotWidth = $clog2(Pixels);

    logic       [AxiDataWidth-1:0] packed_q;
    logic       [AxiDataWidth-1:0] packed_next;
    logic       [   SlotWidth-1:0] slot;
    logic       [     SlotWidth:0] filled;
    logic                          beat_done;
    beat_t                         beat_in;
    beat_addr_t                    beat_addr;
    beat_addr_t                    row_addr;
    beat_addr_t                    burst_addr;
    logic       [  BurstWidth-1:0] burst_beats;
    logic                          burst_close;
    burst_t                        burst_in;
    beat_addr_t                    stride_beats;
    beat_addr_t                    stride_q;
    beat_addr_t                    base;

    if (stream == DispStream) begin : g_disp
      assign base         = disp_base[AddrWidth-1:BeatShift];
      assign stride_beats = beat_addr_t'(disp_stride[StrideWidth-1:BeatShift]);
    end else begin : g_conf
      assign base         = conf_base[AddrWidth-1:BeatShift];
      assign stride_beats = beat_addr_t'(conf_stride[StrideWidth-1:BeatShift]);
    end

    // Lane placement
    assign slot   = column[SlotWidth-1:0];
    assign filled = {1'b0, slot} + (SlotWidth + 1)'(group.count);

    always_comb begin
      packed_next = packed_q;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (GroupWidth'(lane) < group.count) begin
          if (stream == DispStream) begin
            packed_next[(SlotWidth'(slot + SlotWidth'(lane)))*PixelBits+:PixelBits] =
                PixelBits'(group.disp[lane]);
          end else begin
            packed_next[(SlotWidth'(slot + SlotWidth'(lane)))*PixelBits+:PixelBits] =
                PixelBits'(group.conf[lane]);
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (accept) begin
        packed_q <= packed_next;
      end
    end

    assign beat_done = accept && ((filled == (SlotWidth + 1)'(Pixels)) || group.row_last);
    assign beat_in = '{
            data: packed_next,
            last_byte: PositionWidth'((PositionWidth + 1)'(filled) * PixelBytes - 1)
        };

    dgv_post_fifo #(
        .Width($bits(beat_t)),
        .Depth(BeatDepth)
    ) u_beats (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (start),
        .push     (beat_done),
        .push_data(beat_in),
        .full     (beat_full[stream]),
        .pop      (beat_pop[stream]),
        .pop_data (beat_head[stream]),
        .empty    (beat_empty[stream]),
        .idle     (beat_idle[stream])
    );

    // Burst cutting: 16 beats, the last beat of a 4 KB page, or a row end
    assign burst_close = beat_done && ((burst_beats == BurstWidth'(MaxBurstBeats - 1))
        || (beat_addr[PageShift-1:BeatShift] == '1) || group.row_last);
    assign burst_in = '{
            addr: (burst_beats == '0) ? beat_addr : burst_addr,
            beats: burst_beats + 1'b1
        };

    always_ff @(posedge clk) begin
      if (!rst_n || start) begin
        burst_beats <= '0;
      end else if (beat_done) begin
        burst_beats <= burst_close ? '0 : burst_beats + 1'b1;
      end
    end

    // While no burst is open the start address follows the next beat, which
    // keeps the packing enable off these flops
    always_ff @(posedge clk) begin
      if (burst_beats == '0) begin
        burst_addr <= beat_addr;
      end
    end

    // The stride is registered so that row steps start from a flop
    always_ff @(posedge clk) begin
      if (start) begin
        beat_addr <= base;
        row_addr  <= base;
        stride_q  <= stride_beats;
      end else if (beat_done) begin
        if (group.row_last) begin
          beat_addr <= row_addr + stride_q;
          row_addr  <= row_addr + stride_q;
        end else begin
          beat_addr <= beat_addr + 1'b1;
        end
      end
    end

    dgv_post_fifo #(
        .Width($bits(burst_t)),
        .Depth(RequestDepth)
    ) u_requests (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (start),
        .push     (burst_close),
        .push_data(burst_in),
        .full     (request_full[stream]),
        .pop      (request_pop[stream]),
        .pop_data (request_head[stream]),
        .empty    (request_empty[stream]),
        .idle     (request_idle[stream])
    );
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  // The request register holds a burst until the DMA takes it. The two maps
  // take turns when both have a burst ready.
  logic   request_valid_q;
  logic   request_stream_q;
  burst_t request_q;
  logic   request_load;
  logic   request_pick;
  logic   prefer_conf;
  logic   send_full;
  logic   send_push;
  logic   taken;

  assign taken        = wr.req_valid && wr.req_ready;
  assign request_pick = request_empty[DispStream] || (!request_empty[ConfStream] && prefer_conf);
  assign request_load = !hold && (!request_valid_q || taken) && (request_empty != '1);

  always_comb begin
    request_pop = '0;
    if (request_load) begin
      request_pop[request_pick] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start || hold) begin
      request_valid_q <= 1'b0;
      prefer_conf     <= 1'b0;
    end else if (request_load) begin
      request_valid_q <= 1'b1;
      prefer_conf     <= !request_pick;
    end else if (taken) begin
      request_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (request_load) begin
      request_stream_q <= request_pick;
      request_q        <= request_head[request_pick];
    end
  end

  // A request waits for room in the send queue, so its beats always have a place
  assign wr.req_valid = request_valid_q && !send_full;
  assign wr.req_addr  = {request_q.addr, BeatShift'(0)};
  assign wr.req_beats = 5'(request_q.beats);
  assign wr.req_tag   = TagWidth'({epoch, request_stream_q});
  assign send_push    = taken;

  // ---------------------------------------------------------------------------
  // Beats of taken requests
  // ---------------------------------------------------------------------------
  send_t                  send_in;
  send_t                  send_head;
  logic                   send_empty;
  logic                   send_idle;
  logic                   send_pop;
  logic  [BurstWidth-1:0] sent;
  logic                   data_move;
  logic                   send_last;

  assign send_in = '{stream: request_stream_q, beats: request_q.beats};

  dgv_post_fifo #(
      .Width($bits(send_t)),
      .Depth(SendDepth)
  ) u_send (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (start),
      .push     (send_push),
      .push_data(send_in),
      .full     (send_full),
      .pop      (send_pop),
      .pop_data (send_head),
      .empty    (send_empty),
      .idle     (send_idle)
  );

  assign wr.data_valid = !send_empty && !beat_empty[send_head.stream];
  assign wr.data       = beat_head[send_head.stream].data;
  assign send_last     = (sent == send_head.beats - 1'b1);
  assign wr.data_last  = send_last;
  assign data_move     = wr.data_valid && wr.data_ready;
  assign send_pop      = data_move && send_last;

  always_comb begin
    for (int lane = 0; lane < AxiStrbWidth; lane++) begin
      wr.strb[lane] = (PositionWidth'(lane) <= beat_head[send_head.stream].last_byte);
    end
  end

  always_comb begin
    beat_pop = '0;
    if (data_move) begin
      beat_pop[send_head.stream] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      sent <= '0;
    end else if (data_move) begin
      sent <= send_last ? '0 : sent + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  // Responses of an earlier, flushed pass carry the other epoch and are ignored.
  logic [OutstandingWidth-1:0] outstanding;
  logic                        response;
  logic                        unused_done_tag;

  assign response        = wr.done_valid && (wr.done_tag[1] == epoch);
  assign unused_done_tag = ^{wr.done_tag[TagWidth-1:2], wr.done_tag[0]};

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OutstandingWidth'(taken) - OutstandingWidth'(response);
    end
  end

  assign drained = send_idle && !request_valid_q;
  assign finished = frame_seen && !group_valid && (request_idle == '1) && !request_valid_q && send_idle
      && (beat_idle == '1) && (outstanding == '0);

endmodule
