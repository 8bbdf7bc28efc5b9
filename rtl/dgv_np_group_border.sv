// =============================================================================
// dgv_np_group_border.sv
// North and south border copies of one lane group
// =============================================================================

// The edge between a border lane and the row outside has no bank slot, so its
// first-pass values wait here for the second pass of the same zigzag. Only the
// group of tile row 0 keeps a north copy. The tile's last row can be in any
// group, so every group keeps a south copy and writes it while it holds that
// row.
module dgv_np_group_border
  import dgv_pkg::*;
  import dgv_np_pkg::*;
#(
    parameter int Rows     = 8,
    parameter int FirstRow = 0
) (
    input logic clk,
    input logic rst_n,

    // Tile constants
    input logic [RowWidth:0] tile_rows,

    // Beats
    input np_beat_t beat_s2,
    input np_beat_t beat_s3,
    input np_beat_t beat_write,

    // Lane write-back
    input logic [Rows-1:0][NumEdges-1:0][MsgWidth-1:0] out_msg,

    // Imported values at stage 4, and the values for the lanes
    input  logic [1:0][MsgWidth-1:0] ring_value,
    output logic [1:0][MsgWidth-1:0] value
);

  localparam int LaneWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam bit HasNorth = (FirstRow == 0);

  logic unused_inputs;

  assign unused_inputs = ^{beat_s2, beat_s3, beat_write, out_msg};

  // ---------------------------------------------------------------------------
  // South row of the tile
  // ---------------------------------------------------------------------------
  logic [   RowWidth:0] last_row;
  logic                 south_here;
  logic [LaneWidth-1:0] south_lane;

  assign last_row   = tile_rows - 1;
  assign south_here = (int'(last_row) >= FirstRow) && (int'(last_row) < FirstRow + Rows);
  assign south_lane = LaneWidth'(int'(last_row) - FirstRow);

  // ---------------------------------------------------------------------------
  // Copies
  // ---------------------------------------------------------------------------
  logic                    first_write;
  logic                    copy_read;
  logic [DispIdxWidth-1:0] copy_addr;
  logic                    second_s4;
  logic [    MsgWidth-1:0] south_out;

  assign first_write = beat_write.valid && !beat_write.second;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_read <= 1'b0;
    end else begin
      copy_read <= beat_s2.valid && beat_s2.second;
    end
  end

  always_ff @(posedge clk) begin
    copy_addr <= beat_s2.d;
    second_s4 <= beat_s3.second;
  end

  dgv_ram_1r1w #(
      .Width(MsgWidth),
      .Depth(MaxDisp)
  ) u_south (
      .clk       (clk),
      .write_en  (first_write && south_here),
      .write_addr(beat_write.d),
      .write_data(out_msg[south_lane][EdgeSouth]),
      .write_mask('1),
      .read_en   (copy_read),
      .read_addr (copy_addr),
      .read_data (south_out)
  );

  if (HasNorth) begin : g_north
    logic [MsgWidth-1:0] north_out;

    dgv_ram_1r1w #(
        .Width(MsgWidth),
        .Depth(MaxDisp)
    ) u_north (
        .clk       (clk),
        .write_en  (first_write),
        .write_addr(beat_write.d),
        .write_data(out_msg[0][EdgeNorth]),
        .write_mask('1),
        .read_en   (copy_read),
        .read_addr (copy_addr),
        .read_data (north_out)
    );

    assign value[SideNorth] = second_s4 ? north_out : ring_value[SideNorth];
  end else begin : g_no_north
    assign value[SideNorth] = ring_value[SideNorth];
  end

  assign value[SideSouth] = second_s4 ? south_out : ring_value[SideSouth];

endmodule
