// =============================================================================
// dgv_np_stage_line.sv
// Beat stages with the zigzag of each stage
// =============================================================================

module dgv_np_stage_line
  import dgv_np_pkg::*;
#(
    parameter int Stages   = 1,
    parameter int ZigWidth = 1
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  np_beat_t                              beat_in,
    input  logic     [ZigWidth-1:0]               zig_in,
    output np_beat_t [    Stages:1]               beat,
    output logic     [    Stages:1][ZigWidth-1:0] zig
);

  np_beat_t [Stages:0]               beat_from;
  logic     [Stages:0][ZigWidth-1:0] zig_from;

  // Beats, with only the valid bit reset
  dgv_np_delay #(
      .Width     ($bits(np_beat_t)),
      .Depth     (Stages),
      .ResetWidth(1)
  ) u_beat_line (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (beat_in),
      .tap  (beat)
  );

  assign beat_from   = {beat, beat_in};

  // A stage takes the zigzag with its first beat
  assign zig_from[0] = zig_in;

  always_ff @(posedge clk) begin
    for (int s = 1; s <= Stages; s++) begin
      if (beat_from[s-1].valid && beat_from[s-1].first) begin
        zig_from[s] <= zig_from[s-1];
      end
    end
  end

  assign zig = zig_from[Stages:1];

endmodule
