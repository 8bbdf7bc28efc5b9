// =============================================================================
// dgv_np_lanes.sv
// PEs of one lane group and their beat decode
// =============================================================================

module dgv_np_lanes
  import dgv_pkg::*;
#(
    parameter int Rows = 8
) (
    input logic clk,
    input logic rst_n,

    // Used by the testbench's stand-in of this module only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [RowWidth-1:0] first_row,
    /* verilator lint_on UNUSEDSIGNAL */

    // Beat
    input logic                    valid,
    input logic                    first,
    input logic                    last,
    input logic                    second,
    input logic                    descending,
    input logic [DispIdxWidth-1:0] d,
    input logic [DispCntWidth-1:0] disp_range,
    input logic [  SlopeWidth-1:0] slope,
    input logic [  TruncWidth-1:0] trunc,
    input logic [  RecipWidth-1:0] recip,

    // Lanes
    input logic [Rows-1:0]                               lane_valid,
    input logic [Rows-1:0][ NumEdges-1:0]                edge_zero,
    input logic [Rows-1:0][CostWidth-1:0]                cost,
    input logic [Rows-1:0][ NumEdges-1:0][ MsgWidth-1:0] msg,
    input logic [Rows-1:0][ NumEdges-1:0][NormWidth-1:0] norm,

    // Write-back and norms
    output logic                                                 out_valid,
    output logic                                                 out_second,
    output logic [DispIdxWidth-1:0]                              out_d,
    output logic [        Rows-1:0]                              out_lane_valid,
    output logic [        Rows-1:0][NumEdges-1:0][ MsgWidth-1:0] out_msg,
    output logic                                                 norm_valid,
    output logic [        Rows-1:0][NumEdges-1:0][NormWidth-1:0] out_norm,

    // Beliefs
    output logic                                  belief_valid,
    output logic                                  belief_first,
    output logic                                  belief_last,
    output logic                                  belief_descending,
    output logic [DispIdxWidth-1:0]               belief_d,
    output logic [        Rows-1:0][MsgWidth-1:0] belief
);

  localparam int IndexWidth = DispIdxWidth;

  logic [DispCntWidth-1:0] range_q;
  logic                    descending_q;

  // ---------------------------------------------------------------------------
  // Beat decode
  // ---------------------------------------------------------------------------
  logic                    port_first;
  logic                    port_start;
  logic                    port_second_q;
  logic [  IndexWidth-1:0] port_index;
  logic [  IndexWidth-1:0] port_index_q;
  logic [DispCntWidth-1:0] port_range;

  assign port_first = valid && first;
  assign port_start = valid && (first || (second && !port_second_q));
  assign port_index = port_start ? '0 : port_index_q + 1'b1;
  assign port_range = first ? disp_range : range_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_second_q <= 1'b0;
      port_index_q  <= '0;
    end else if (valid) begin
      port_second_q <= second;
      port_index_q  <= port_index;
    end
  end

  always_ff @(posedge clk) begin
    if (port_first) begin
      range_q      <= disp_range;
      descending_q <= descending;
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
    logic [Rows-1:0]         lanes;
  } beat_t;

  beat_t            port_beat;
  beat_t            beat_line  [1:Stages];
  logic  [Stages:1] valid_line;

  always_comb begin
    port_beat.first       = first;
    port_beat.second      = second;
    port_beat.start       = port_start;
    port_beat.last        = last;
    // The bypass beats ignore the message port, whose value the store cannot
    // yet have written back
    port_beat.bypass      = second && (port_index < IndexWidth'(PeBypassBeats));
    port_beat.belief_last = !second && (port_index == IndexWidth'(port_range - 1'b1));
    port_beat.d           = d;
    port_beat.lanes       = lane_valid;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_line <= '0;
    end else begin
      valid_line <= {valid_line[Stages-1:1], valid};
    end
  end

  always_ff @(posedge clk) begin
    beat_line[1] <= port_beat;
    for (int s = 2; s <= Stages; s++) begin
      beat_line[s] <= beat_line[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  for (genvar lane = 0; lane < Rows; lane++) begin : g_lane
    dgv_pe u_pe (
        .clk        (clk),
        .rst_n      (rst_n),
        .port_first (port_first),
        .port_second(second),
        .beat_valid (valid_line[1]),
        .beat_second(beat_line[1].second),
        .beat_start (beat_line[1].start),
        .beat_bypass(beat_line[1].bypass),
        .beat_last  (beat_line[1].last),
        .slope      (slope),
        .trunc      (trunc),
        .recip      (recip),
        .cost       (cost[lane]),
        .msg        (msg[lane]),
        .norm       (norm[lane]),
        .edge_zero  (edge_zero[lane]),
        .out_msg    (out_msg[lane]),
        .belief     (belief[lane]),
        .out_norm   (out_norm[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  localparam int OutStage = PeMsgLatency;
  localparam int BeliefStage = PeBeliefLatency;

  assign out_valid         = valid_line[OutStage];
  assign out_second        = beat_line[OutStage].second;
  assign out_d             = beat_line[OutStage].d;
  assign out_lane_valid    = beat_line[OutStage].lanes;
  assign norm_valid        = valid_line[Stages] && beat_line[Stages].last;

  assign belief_valid      = valid_line[BeliefStage] && !beat_line[BeliefStage].second;
  assign belief_first      = valid_line[BeliefStage] && beat_line[BeliefStage].first;
  assign belief_last       = valid_line[BeliefStage] && beat_line[BeliefStage].belief_last;
  assign belief_descending = descending_q;
  assign belief_d          = beat_line[BeliefStage].d;

endmodule
