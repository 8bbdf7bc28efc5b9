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

  localparam int DataWidth = $bits(np_beat_t) - 1;

  // Only the valid bits are reset
  logic     [Stages:0]                valid;
  logic     [Stages:0][DataWidth-1:0] data;
  np_beat_t [Stages:0]                beat_from;
  logic     [Stages:0][ ZigWidth-1:0] zig_from;

  assign valid[0]    = beat_in.valid;
  assign data[0]     = beat_in[DataWidth-1:0];
  assign zig_from[0] = zig_in;

  for (genvar s = 0; s <= Stages; s++) begin : g_beat
    assign beat_from[s] = {valid[s], data[s]};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid[Stages:1] <= '0;
    end else begin
      valid[Stages:1] <= valid[Stages-1:0];
    end
  end

  // A stage takes the zigzag with its first beat
  always_ff @(posedge clk) begin
    data[Stages:1] <= data[Stages-1:0];
    for (int s = 1; s <= Stages; s++) begin
      if (beat_from[s-1].valid && beat_from[s-1].first) begin
        zig_from[s] <= zig_from[s-1];
      end
    end
  end

  assign beat = beat_from[Stages:1];
  assign zig  = zig_from[Stages:1];

endmodule
