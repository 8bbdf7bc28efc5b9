// =============================================================================
// dgv_np_north_copy.sv
// First-pass copy of the north border edge
// =============================================================================

module dgv_np_north_copy
  import dgv_pkg::*;
  import dgv_np_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Beat of the chain, in the time of group 0
    input np_beat_t beat,

    // Message of group 0's top lane to the north, and the word read back
    input  logic [MsgWidth-1:0] top_msg,
    output logic [MsgWidth-1:0] copy_word
);

  localparam int WriteStage = 3 + PeMsgLatency;

  // ---------------------------------------------------------------------------
  // Beat stages
  // ---------------------------------------------------------------------------
  np_beat_t                beat_s2;
  np_beat_t [WriteStage:1] beat_line;
  np_beat_t                beat_write;

  always_ff @(posedge clk) begin
    beat_s2 <= beat;
    if (!rst_n) begin
      beat_s2.valid <= 1'b0;
    end
  end

  // Tap k holds the beat of stage 2 k cycles later
  dgv_np_delay #(
      .Width     ($bits(np_beat_t)),
      .Depth     (WriteStage),
      .ResetWidth(1)
  ) u_beat_line (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (beat_s2),
      .tap  (beat_line)
  );

  assign beat_write = beat_line[WriteStage];

  // ---------------------------------------------------------------------------
  // Copy
  // ---------------------------------------------------------------------------
  // Group 0 sends the first-pass value of its top lane's north edge at the
  // write-back, and takes it back at stage 4 of the second pass.
  logic                    copy_write;
  logic                    copy_read;
  logic [DispIdxWidth-1:0] copy_addr;

  assign copy_write = beat_write.valid && !beat_write.second;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_read <= 1'b0;
    end else begin
      copy_read <= beat_s2.valid && beat_s2.second;
    end
  end

  always_ff @(posedge clk) begin
    copy_addr <= beat_s2.d;
  end

  dgv_ram_1r1w #(
      .Width(MsgWidth),
      .Depth(MaxDisp)
  ) u_copy (
      .clk       (clk),
      .write_en  (copy_write),
      .write_addr(beat_write.d),
      .write_data(top_msg),
      .write_mask('1),
      .read_en   (copy_read),
      .read_addr (copy_addr),
      .read_data (copy_word)
  );

  logic unused_inputs;

  assign unused_inputs = ^{beat_line[WriteStage-1:1], beat_write.first, beat_write.last, beat_write.descending};

endmodule
