// =============================================================================
// dgv_upsample_fetch.sv
// Guide image reads of the upsampler
// =============================================================================

// Two streams share the read client. The mean stream brings each row pair
// chunk by chunk for the 2x2 guide means, and the pixel stream brings the
// guide rows in output order. Each has its own reorder buffer.
module dgv_upsample_fetch
  import dgv_pkg::*;
#(
    parameter int Slots = 4,
    localparam int BeatShift = $clog2(BeatBytes),
    localparam int RowBeatWidth = XWidth - BeatShift + 1
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // Held high while no pass runs; the setup values are stable otherwise
    input  logic                                    clear,
    input  logic                                    epoch,
    input  logic            [AddrWidth-1:BeatShift] base,
    input  logic            [AddrWidth-1:BeatShift] stride,
    input  logic            [           YWidth-1:0] pairs,
    input  logic            [           YWidth-1:0] rows,
    input  logic                                    odd_height,
    input  logic            [     RowBeatWidth-1:0] row_beats,
    // Read DMA
           dgv_rd_if.client                         rd,
    // Beats of the row pairs
    output logic                                    mean_valid,
    input  logic                                    mean_ready,
    output logic            [     AxiDataWidth-1:0] mean_data,
    // Beats of the guide rows
    output logic                                    guide_valid,
    input  logic                                    guide_ready,
    output logic            [     AxiDataWidth-1:0] guide_data
);

  localparam int TagWidth = rd.TagWidth;
  localparam int Streams = 2;
  localparam int MeanStream = 0;
  localparam int GuideStream = 1;
  localparam int SlotWidth = $clog2(Slots);

  typedef logic [AddrWidth-1:BeatShift] beat_addr_t;

  if (TagWidth < 2 + SlotWidth) begin : g_tag_check
    $error("dgv_upsample_fetch needs a wider read tag");
  end

  // ---------------------------------------------------------------------------
  // Request generators
  // ---------------------------------------------------------------------------
  logic       [Streams-1:0]                next_valid;
  logic       [Streams-1:0]                next_take;
  beat_addr_t [Streams-1:0]                next_addr;
  logic       [Streams-1:0][          4:0] next_beats;
  logic       [Streams-1:0]                alloc_ready;
  logic       [Streams-1:0][SlotWidth-1:0] alloc_slot;
  logic       [Streams-1:0]                wanted;

  dgv_upsample_requests #(
      .Pairs(1'b1)
  ) u_mean_requests (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .base      (base),
      .stride    (stride),
      .rows      (pairs),
      .clamp_last(odd_height),
      .row_beats (row_beats),
      .req_valid (next_valid[MeanStream]),
      .req_take  (next_take[MeanStream]),
      .req_addr  (next_addr[MeanStream]),
      .req_beats (next_beats[MeanStream])
  );

  dgv_upsample_requests #(
      .Pairs(1'b0)
  ) u_guide_requests (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .base      (base),
      .stride    (stride),
      .rows      (rows),
      .clamp_last(1'b0),
      .row_beats (row_beats),
      .req_valid (next_valid[GuideStream]),
      .req_take  (next_take[GuideStream]),
      .req_addr  (next_addr[GuideStream]),
      .req_beats (next_beats[GuideStream])
  );

  // ---------------------------------------------------------------------------
  // Request register
  // ---------------------------------------------------------------------------
  logic request_valid_q;
  logic request_load;
  logic pick;
  logic prefer_guide;
  logic taken;

  assign wanted       = next_valid & alloc_ready;
  assign taken        = rd.req_valid && rd.req_ready;
  assign pick         = !wanted[MeanStream] || (wanted[GuideStream] && prefer_guide);
  // The register is refilled only once empty, so the read DMA's ready reaches
  // the valid flag alone and not the request generators. A request every two
  // cycles keeps the data bus busy with chunks of two beats or more.
  assign request_load = !request_valid_q && (wanted != '0);

  always_comb begin
    next_take = '0;
    if (request_load) begin
      next_take[pick] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      request_valid_q <= 1'b0;
      prefer_guide    <= 1'b0;
    end else if (request_load) begin
      request_valid_q <= 1'b1;
      prefer_guide    <= !pick;
    end else if (taken) begin
      request_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (request_load) begin
      rd.req_addr  <= {next_addr[pick], BeatShift'(0)};
      rd.req_beats <= next_beats[pick];
      rd.req_tag   <= {epoch, pick, (TagWidth - 2)'(alloc_slot[pick])};
    end
  end

  assign rd.req_valid = request_valid_q;

  // ---------------------------------------------------------------------------
  // Reorder buffers
  // ---------------------------------------------------------------------------
  logic                                 current;
  logic [Streams-1:0]                   out_valid;
  logic [Streams-1:0]                   out_ready;
  logic [Streams-1:0][AxiDataWidth-1:0] out_data;
  logic                                 unused_data;

  // Beats of a flushed pass carry the other epoch and are dropped
  assign current     = rd.data_valid && !clear && (rd.data_tag[TagWidth-1] == epoch);
  assign unused_data = ^{rd.data_last, rd.data_tag >> SlotWidth};

  for (genvar stream = 0; stream < Streams; stream++) begin : g_rob
    dgv_post_rob #(
        .Slots(Slots)
    ) u_rob (
        .clk        (clk),
        .rst_n      (rst_n),
        .clear      (clear),
        .alloc_ready(alloc_ready[stream]),
        .alloc_slot (alloc_slot[stream]),
        .alloc      (next_take[stream]),
        .alloc_beats(next_beats[stream]),
        .fill_valid (current && (rd.data_tag[TagWidth-2] == 1'(stream))),
        .fill_slot  (rd.data_tag[SlotWidth-1:0]),
        .fill_data  (rd.data),
        .out_valid  (out_valid[stream]),
        .out_ready  (out_ready[stream]),
        .out_data   (out_data[stream])
    );
  end

  assign mean_valid             = out_valid[MeanStream];
  assign mean_data              = out_data[MeanStream];
  assign out_ready[MeanStream]  = mean_ready;
  assign guide_valid            = out_valid[GuideStream];
  assign guide_data             = out_data[GuideStream];
  assign out_ready[GuideStream] = guide_ready;

endmodule
