// =============================================================================
// dgv_msg_array.sv  Message array of one engine
// =============================================================================

module dgv_msg_array
  import dgv_pkg::*;
#(
    parameter int Rows = NumPe
) (
    input logic                clk,
    input logic                rst_n,
          dgv_pe_if.pe         pe,
          dgv_belief_if.source belief
);

  localparam int IndexWidth = DispIdxWidth;

  // Zigzag parameters, taken with first
  logic       [DispCntWidth-1:0] range_q;
  logic       [  RecipWidth-1:0] recip;
  logic                          descending_q;
  node_info_t                    info_q;

  // ---------------------------------------------------------------------------
  // Beat decode
  // ---------------------------------------------------------------------------
  logic                          port_first;
  logic                          port_start;
  logic                          port_second_q;
  logic       [  IndexWidth-1:0] port_index;
  logic       [  IndexWidth-1:0] port_index_q;
  logic       [DispCntWidth-1:0] port_range;

  assign port_first = pe.valid && pe.first;
  assign port_start = pe.valid && (pe.first || (pe.second && !port_second_q));
  assign port_index = port_start ? '0 : port_index_q + 1'b1;
  assign port_range = pe.first ? pe.disp_range : range_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_second_q <= 1'b0;
      port_index_q  <= '0;
    end else if (pe.valid) begin
      port_second_q <= pe.second;
      port_index_q  <= port_index;
    end
  end

  // ---------------------------------------------------------------------------
  // Zigzag parameters
  // ---------------------------------------------------------------------------
  dgv_recip_rom u_recip_rom (
      .disp_range(pe.disp_range),
      .recip     (recip)
  );

  always_ff @(posedge clk) begin
    if (port_first) begin
      range_q      <= pe.disp_range;
      descending_q <= pe.descending;
      info_q       <= pe.info;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage controls
  // ---------------------------------------------------------------------------
  // Entry s of the beat line holds the beat whose stage s runs this cycle
  localparam int Stages = PeNormLatency;

  typedef struct packed {
    logic                    first;
    logic                    second;
    logic                    start;
    logic                    last;
    logic                    bypass;
    logic                    belief_last;
    logic [DispIdxWidth-1:0] d;
    logic [NumPe-1:0]        lanes;
  } beat_t;

  beat_t            port_beat;
  beat_t            beat_line  [1:Stages];
  logic  [Stages:1] valid_line;

  always_comb begin
    port_beat.first       = pe.first;
    port_beat.second      = pe.second;
    port_beat.start       = port_start;
    port_beat.last        = pe.last;
    // The bypass beats ignore the message port, whose value the store cannot
    // yet have written back
    port_beat.bypass      = pe.second && (port_index < IndexWidth'(PeBypassBeats));
    port_beat.belief_last = !pe.second && (port_index == IndexWidth'(port_range - 1'b1));
    port_beat.d           = pe.d;
    port_beat.lanes       = pe.lane_valid;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_line <= '0;
    end else begin
      valid_line <= {valid_line[Stages-1:1], pe.valid};
    end
  end

  // Beat fields, qualified by the valid bits above
  always_ff @(posedge clk) begin
    beat_line[1] <= port_beat;
    for (int s = 2; s <= Stages; s++) begin
      beat_line[s] <= beat_line[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  logic [NumPe-1:0][MsgWidth-1:0] lane_belief;

  for (genvar lane = 0; lane < Rows; lane++) begin : g_lane
    dgv_pe u_pe (
        .clk        (clk),
        .rst_n      (rst_n),
        .port_first (port_first),
        .port_second(pe.second),
        .beat_valid (valid_line[1]),
        .beat_second(beat_line[1].second),
        .beat_start (beat_line[1].start),
        .beat_bypass(beat_line[1].bypass),
        .beat_last  (beat_line[1].last),
        .slope      (pe.slope),
        .trunc      (pe.trunc),
        .recip      (recip),
        .cost       (pe.cost[lane]),
        .msg        (pe.msg[lane]),
        .norm       (pe.norm[lane]),
        .edge_zero  (pe.edge_zero[lane]),
        .out_msg    (pe.out_msg[lane]),
        .belief     (lane_belief[lane]),
        .out_norm   (pe.out_norm[lane])
    );
  end

  // Lanes past Rows exist only in reduced builds and carry no PE
  for (genvar lane = Rows; lane < NumPe; lane++) begin : g_idle_lane
    logic unused_lane;

    assign unused_lane       = ^{pe.edge_zero[lane], pe.cost[lane], pe.msg[lane], pe.norm[lane]};
    assign pe.out_msg[lane]  = '0;
    assign lane_belief[lane] = '0;
    assign pe.out_norm[lane] = '0;
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  localparam int OutStage = PeMsgLatency;
  localparam int BeliefStage = PeBeliefLatency;

  assign pe.out_valid      = valid_line[OutStage];
  assign pe.out_second     = beat_line[OutStage].second;
  assign pe.out_d          = beat_line[OutStage].d;
  assign pe.out_lane_valid = beat_line[OutStage].lanes;
  assign pe.norm_valid     = valid_line[Stages] && beat_line[Stages].last;

  assign belief.valid      = valid_line[BeliefStage] && !beat_line[BeliefStage].second;
  assign belief.first      = valid_line[BeliefStage] && beat_line[BeliefStage].first;
  assign belief.last       = valid_line[BeliefStage] && beat_line[BeliefStage].belief_last;
  assign belief.descending = descending_q;
  assign belief.d          = beat_line[BeliefStage].d;
  assign belief.belief     = lane_belief;
  assign belief.info       = info_q;

endmodule
