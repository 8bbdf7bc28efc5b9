// =============================================================================
// dgv_postfilter_read.sv
// Raw map reads and uniqueness threshold of the post-filter
// =============================================================================

// Each raw map is one region of padded rows, read front to back in bursts of
// 16 beats. The regions start on 4 KB boundaries and every burst but the last
// starts on a 256-byte boundary, so no burst crosses 4 KB. The beats are split
// into groups of four pixels per row, and a row's padding is skipped.
module dgv_postfilter_read
  import dgv_pkg::*;
#(
    parameter int DispSlots = 8,
    parameter int ConfSlots = 4,
    localparam int Lanes = 4,
    localparam int QuadWidth = XWidth - 1,
    localparam int TotalWidth = 19
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    // Held high while no pass runs; the setup values are stable otherwise
    input  logic                                               clear,
    input  logic                                               epoch,
    input  addr_t                                              disp_region,
    input  addr_t                                              conf_region,
    input  logic            [TotalWidth-1:0]                   disp_total,
    input  logic            [TotalWidth-1:0]                   conf_total,
    input  logic            [ QuadWidth-1:0]                   quads,
    input  logic            [ ConfWidth-1:0]                   threshold,
    // Read DMA
           dgv_rd_if.client                                    rd,
    // Thresholded groups of four pixels, row by row
    output logic                                               out_valid,
    input  logic                                               out_ready,
    output logic            [     Lanes-1:0][DispOutWidth-1:0] out_disp,
    output logic            [     Lanes-1:0][   ConfWidth-1:0] out_conf
);

  localparam int TagWidth = rd.TagWidth;
  localparam int Streams = 2;
  localparam int DispStream = 0;
  localparam int ConfStream = 1;
  localparam int SlotTagWidth = TagWidth - 2;
  localparam int BeatShift = $clog2(BeatBytes);
  localparam int DispSlotWidth = $clog2(DispSlots);
  localparam int ConfSlotWidth = $clog2(ConfSlots);

  typedef logic [AddrWidth-1:BeatShift] beat_addr_t;

  // Regions start on 4 KB boundaries
  logic unused_offsets;

  assign unused_offsets = ^{disp_region[BeatShift-1:0], conf_region[BeatShift-1:0]};

  if ((TagWidth < 2 + DispSlotWidth) || (TagWidth < 2 + ConfSlotWidth)) begin : g_tag_check
    $error("dgv_postfilter_read needs a wider read tag");
  end

  // ---------------------------------------------------------------------------
  // Request generation
  // ---------------------------------------------------------------------------
  // Each stream keeps its own address, remaining beats and next burst size,
  // so the choice of stream only steers enables. Every burst but a region's
  // last has 16 beats, and the address after the last one is never used.
  beat_addr_t [Streams-1:0]                   next_addr;
  logic       [Streams-1:0][  TotalWidth-1:0] remaining;
  logic       [Streams-1:0][             4:0] next_beats;
  logic       [Streams-1:0]                   alloc_ready;
  logic       [Streams-1:0]                   alloc;
  logic       [Streams-1:0][SlotTagWidth-1:0] alloc_slot;
  logic       [Streams-1:0]                   wanted;
  logic       [Streams-1:0][  TotalWidth-1:0] start_total;
  beat_addr_t [Streams-1:0]                   start_addr;
  logic                                       request_valid_q;
  logic                                       request_load;
  logic                                       pick;
  logic                                       prefer_conf;
  logic                                       taken;

  assign start_total[DispStream] = disp_total;
  assign start_total[ConfStream] = conf_total;
  assign start_addr[DispStream]  = disp_region[AddrWidth-1:BeatShift];
  assign start_addr[ConfStream]  = conf_region[AddrWidth-1:BeatShift];

  function automatic logic [4:0] burst_size(input logic [TotalWidth-1:0] left);
    return (left > TotalWidth'(MaxBurstBeats)) ? 5'(MaxBurstBeats) : 5'(left);
  endfunction

  for (genvar stream = 0; stream < Streams; stream++) begin : g_stream
    assign wanted[stream] = (remaining[stream] != '0) && alloc_ready[stream];

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        remaining[stream]  <= start_total[stream];
        next_beats[stream] <= burst_size(start_total[stream]);
        next_addr[stream]  <= start_addr[stream];
      end else if (alloc[stream]) begin
        remaining[stream]  <= remaining[stream] - TotalWidth'(next_beats[stream]);
        next_beats[stream] <= burst_size(remaining[stream] - TotalWidth'(next_beats[stream]));
        next_addr[stream]  <= next_addr[stream] + beat_addr_t'(MaxBurstBeats);
      end
    end
  end

  assign taken        = rd.req_valid && rd.req_ready;
  assign pick         = !wanted[DispStream] || (wanted[ConfStream] && prefer_conf);
  assign request_load = (!request_valid_q || taken) && (wanted != '0);

  always_comb begin
    alloc = '0;
    if (request_load) begin
      alloc[pick] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      request_valid_q <= 1'b0;
      prefer_conf     <= 1'b0;
    end else if (request_load) begin
      request_valid_q <= 1'b1;
      prefer_conf     <= !pick;
    end else if (taken) begin
      request_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (request_load) begin
      rd.req_addr  <= {next_addr[pick], BeatShift'(0)};
      rd.req_beats <= next_beats[pick];
      rd.req_tag   <= {epoch, pick, alloc_slot[pick]};
    end
  end

  assign rd.req_valid = request_valid_q;

  // ---------------------------------------------------------------------------
  // Reorder buffers
  // ---------------------------------------------------------------------------
  logic [Streams-1:0]                   fill;
  logic [Streams-1:0]                   beat_valid;
  logic [Streams-1:0]                   beat_pop;
  logic [Streams-1:0][AxiDataWidth-1:0] beat_data;
  logic                                 current;

  // Beats of a flushed pass carry the other epoch and are dropped
  assign current = rd.data_valid && !clear && (rd.data_tag[TagWidth-1] == epoch);

  for (genvar stream = 0; stream < Streams; stream++) begin : g_rob
    localparam int Slots = (stream == DispStream) ? DispSlots : ConfSlots;
    localparam int SlotWidth = $clog2(Slots);

    logic [SlotWidth-1:0] slot;

    assign fill[stream]       = current && (rd.data_tag[TagWidth-2] == 1'(stream));
    assign alloc_slot[stream] = SlotTagWidth'(slot);

    dgv_post_rob #(
        .Slots(Slots)
    ) u_rob (
        .clk        (clk),
        .rst_n      (rst_n),
        .clear      (clear),
        .alloc_ready(alloc_ready[stream]),
        .alloc_slot (slot),
        .alloc      (alloc[stream]),
        .alloc_beats(next_beats[stream]),
        .fill_valid (fill[stream]),
        .fill_slot  (rd.data_tag[SlotWidth-1:0]),
        .fill_data  (rd.data),
        .out_valid  (beat_valid[stream]),
        .out_ready  (beat_pop[stream]),
        .out_data   (beat_data[stream])
    );
  end

  // Slots are counted per beat, so the last flag is not needed
  logic unused_data;

  assign unused_data = ^{rd.data_last, rd.data_tag >> DispSlotWidth};

  // ---------------------------------------------------------------------------
  // Groups of four pixels
  // ---------------------------------------------------------------------------
  // A disparity beat holds two groups and a confidence beat four; the last
  // group of a row also takes the beats' padding with it.
  logic [QuadWidth-1:0]                   quad;
  logic                                   row_end;
  logic                                   advance;
  logic                                   out_free;
  logic [    Lanes-1:0][DispOutWidth-1:0] disp_group;
  logic [    Lanes-1:0][   ConfWidth-1:0] conf_group;

  assign row_end = (quad == quads - 1'b1);
  assign out_free = !out_valid || out_ready;
  assign advance = out_free && (beat_valid == '1);

  assign beat_pop[DispStream] = advance && (quad[0] || row_end);
  assign beat_pop[ConfStream] = advance && ((quad[1:0] == 2'd3) || row_end);

  assign disp_group = beat_data[DispStream][quad[0]*Lanes*DispOutWidth+:Lanes*DispOutWidth];
  assign conf_group = beat_data[ConfStream][quad[1:0]*Lanes*ConfWidth+:Lanes*ConfWidth];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      quad      <= '0;
      out_valid <= 1'b0;
    end else begin
      if (advance) begin
        quad <= row_end ? '0 : quad + 1'b1;
      end
      if (out_free) begin
        out_valid <= advance;
      end
    end
  end

  // Uniqueness threshold
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (conf_group[lane] < threshold) begin
          out_disp[lane] <= DispInvalid;
          out_conf[lane] <= '0;
        end else begin
          out_disp[lane] <= disp_group[lane];
          out_conf[lane] <= conf_group[lane];
        end
      end
    end
  end

endmodule
