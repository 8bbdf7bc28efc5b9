// =============================================================================
// dgv_msg_array.sv  Message array of one engine
// =============================================================================

module dgv_msg_array
  import dgv_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          dgv_pe_if.pe         pe,
          dgv_belief_if.source belief
);

  localparam int IndexWidth = DispIdxWidth;

  // Zigzag parameters, taken with first
  logic       [DispCntWidth-1:0] range_q;
  logic       [  SlopeWidth-1:0] slope_q;
  logic       [  TruncWidth-1:0] trunc_q;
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
      slope_q      <= pe.slope;
      trunc_q      <= pe.trunc;
      descending_q <= pe.descending;
      info_q       <= pe.info;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage controls
  // ---------------------------------------------------------------------------
  // Beat registers: in after stage 0, mid after stage 1, out after stage 2
  typedef struct packed {
    logic                    first;
    logic                    second;
    logic                    start;
    logic                    last;
    logic                    belief_last;
    logic [DispIdxWidth-1:0] d;
  } beat_t;

  beat_t                    port_beat;
  beat_t                    in_beat_q;
  beat_t                    mid_beat_q;
  logic                     in_valid_q;
  logic                     mid_valid_q;
  logic                     out_valid_q;
  logic                     out_second_q;
  logic                     out_last_q;
  logic  [DispIdxWidth-1:0] out_d_q;
  logic                     port_bypass;
  logic                     in_bypass_q;
  logic  [       NumPe-1:0] in_lanes_q;
  logic  [       NumPe-1:0] mid_lanes_q;
  logic  [       NumPe-1:0] out_lanes_q;
  logic                     norm_load;
  logic                     norm_valid_q;

  // The bypass beats ignore the message port, whose value the store cannot
  // yet have written back
  assign port_bypass = pe.second && (port_index < IndexWidth'(PeBypassBeats));

  always_comb begin
    port_beat.first       = pe.first;
    port_beat.second      = pe.second;
    port_beat.start       = port_start;
    port_beat.last        = pe.last;
    port_beat.belief_last = !pe.second && (port_index == IndexWidth'(port_range - 1'b1));
    port_beat.d           = pe.d;
  end

  assign norm_load = out_valid_q && out_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_q   <= 1'b0;
      mid_valid_q  <= 1'b0;
      out_valid_q  <= 1'b0;
      norm_valid_q <= 1'b0;
    end else begin
      in_valid_q   <= pe.valid;
      mid_valid_q  <= in_valid_q;
      out_valid_q  <= mid_valid_q;
      norm_valid_q <= norm_load;
    end
  end

  // Beat fields, qualified by the valid bits above
  always_ff @(posedge clk) begin
    in_beat_q    <= port_beat;
    mid_beat_q   <= in_beat_q;
    out_second_q <= mid_beat_q.second;
    out_last_q   <= mid_beat_q.last;
    out_d_q      <= mid_beat_q.d;
    in_bypass_q  <= port_bypass;
    in_lanes_q   <= pe.lane_valid;
    mid_lanes_q  <= in_lanes_q;
    out_lanes_q  <= mid_lanes_q;
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  logic [NumPe-1:0][MsgWidth-1:0] lane_belief;

  for (genvar lane = 0; lane < NumPe; lane++) begin : g_lane
    dgv_pe u_pe (
        .clk        (clk),
        .port_first (port_first),
        .port_second(pe.second),
        .back_valid (in_valid_q),
        .back_second(in_beat_q.second),
        .back_start (in_beat_q.start),
        .back_bypass(in_bypass_q),
        .fwd_valid  (mid_valid_q),
        .fwd_second (mid_beat_q.second),
        .fwd_start  (mid_beat_q.start),
        .norm_load  (norm_load),
        .slope      (slope_q),
        .trunc      (trunc_q),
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

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign pe.out_valid      = out_valid_q;
  assign pe.out_second     = out_second_q;
  assign pe.out_d          = out_d_q;
  assign pe.out_lane_valid = out_lanes_q;
  assign pe.norm_valid     = norm_valid_q;

  assign belief.valid      = mid_valid_q && !mid_beat_q.second;
  assign belief.first      = mid_valid_q && mid_beat_q.first;
  assign belief.last       = mid_valid_q && mid_beat_q.belief_last;
  assign belief.descending = descending_q;
  assign belief.d          = mid_beat_q.d;
  assign belief.belief     = lane_belief;
  assign belief.info       = info_q;

endmodule
