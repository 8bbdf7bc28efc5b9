// =============================================================================
// dgv_sched_grid.sv  Tile walk of one outer iteration
// =============================================================================

// Tiles are walked in raster order by adding the pitch, and the last tile of
// a row or column is the one whose extent reaches the level size, so no
// division is needed. The tile fields are registered one cycle after the
// walk moves, and tile_valid is low in that cycle.
module dgv_sched_grid
  import dgv_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [      XWidth-1:0] level_width,
    input  logic [      YWidth-1:0] level_height,
    input  logic [      XWidth-1:0] tile_width,
    input  logic [      RowWidth:0] tile_height,
    input  logic [      XWidth-1:0] pitch_x,
    input  logic [      YWidth-1:0] pitch_y,
    input  logic [OverlapWidth-2:0] half_overlap,
    input  logic                    arm,
    input  logic [  OuterWidth-1:0] arm_iter,
    input  logic                    advance,
    input  logic                    clear,
    output logic                    walking,
    output logic [  OuterWidth-1:0] iter,
    output logic [      XWidth-1:0] walk_col,
    output logic [      YWidth-1:0] walk_row,
    output logic                    tile_valid,
    output logic [      XWidth-1:0] x0,
    output logic [      YWidth-1:0] y0,
    output logic [      XWidth-1:0] cols,
    output logic [      RowWidth:0] rows,
    output logic [      XWidth-1:0] core_x0,
    output logic [      XWidth-1:0] core_x1,
    output logic [      YWidth-1:0] core_y0,
    output logic [      YWidth-1:0] core_y1,
    output logic [      XWidth-1:0] tile_col,
    output logic [      YWidth-1:0] tile_row,
    output logic                    first_col,
    output logic                    last_col,
    output logic                    first_row,
    output logic                    last_row,
    output logic [      XWidth-1:0] dep_col,
    output logic [      YWidth-1:0] dep_row
);

  // ---------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------
  logic [XWidth-1:0] walk_x;
  logic [YWidth-1:0] walk_y;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walking  <= 1'b0;
      iter     <= '0;
      walk_x   <= '0;
      walk_y   <= '0;
      walk_col <= '0;
      walk_row <= '0;
    end else begin
      if (clear) begin
        walking <= 1'b0;
      end else if (arm) begin
        walking  <= 1'b1;
        iter     <= arm_iter;
        walk_x   <= '0;
        walk_y   <= '0;
        walk_col <= '0;
        walk_row <= '0;
      end else if (advance) begin
        if (!last_col) begin
          walk_x   <= walk_x + pitch_x;
          walk_col <= walk_col + 1'b1;
        end else if (!last_row) begin
          walk_x   <= '0;
          walk_col <= '0;
          walk_y   <= walk_y + pitch_y;
          walk_row <= walk_row + 1'b1;
        end else begin
          walking <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tile fields
  // ---------------------------------------------------------------------------
  logic [XWidth-1:0] remain_x;
  logic [YWidth-1:0] remain_y;
  logic              end_x;
  logic              end_y;
  logic [XWidth-1:0] extent_x;
  logic [RowWidth:0] extent_y;

  assign remain_x = level_width - walk_x;
  assign remain_y = level_height - walk_y;
  assign end_x    = (remain_x <= tile_width);
  assign end_y    = (remain_y <= YWidth'(tile_height));
  assign extent_x = end_x ? remain_x : tile_width;
  assign extent_y = end_y ? (RowWidth + 1)'(remain_y) : tile_height;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_valid <= 1'b0;
    end else begin
      tile_valid <= walking && !clear && !arm && !advance;
    end
  end

  always_ff @(posedge clk) begin
    x0        <= walk_x;
    y0        <= walk_y;
    cols      <= extent_x;
    rows      <= extent_y;
    core_x0   <= walk_x + ((walk_col != '0) ? XWidth'(half_overlap) : '0);
    core_x1   <= walk_x + extent_x - XWidth'(1) - (end_x ? '0 : XWidth'(half_overlap));
    core_y0   <= walk_y + ((walk_row != '0) ? YWidth'(half_overlap) : '0);
    core_y1   <= walk_y + YWidth'(extent_y) - YWidth'(1) - (end_y ? '0 : YWidth'(half_overlap));
    tile_col  <= walk_col;
    tile_row  <= walk_row;
    first_col <= (walk_col == '0);
    last_col  <= end_x;
    first_row <= (walk_row == '0);
    last_row  <= end_y;

    // Last neighbour in raster order: below, else to the right, else itself
    dep_col   <= walk_col + ((end_y && !end_x) ? XWidth'(1) : '0);
    dep_row   <= walk_row + (end_y ? '0 : YWidth'(1));
  end

endmodule
