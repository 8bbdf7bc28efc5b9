// =============================================================================
// dgv_np_group_seed.sv
// Initial messages of one lane group
// =============================================================================

// Parent column 0 of a zigzag is the parent of the column west of its left one,
// and parent row 0 of the group is the parent of the row above its first lane.
// A spare set takes the next zigzag's terms while this one's beats use the
// other set, which is loaded with the zigzag's first beat.
module dgv_np_group_seed
  import dgv_pkg::*;
  import dgv_np_pkg::*;
#(
    parameter int Rows = 8,

    localparam int ProductWidth = SlopeWidth + DispIdxWidth,
    localparam int Parents      = Rows / 2 + 2
) (
    input logic clk,
    input logic rst_n,

    // First row of the group, even
    input logic [RowWidth-1:0] first_row,

    // Tile constants
    input logic                  seeded,
    input logic [SlopeWidth-1:0] slope,
    input logic [TruncWidth-1:0] trunc,
    input logic                  parity,
    input logic                  y0_odd,
    input logic                  top,

    // Parent terms of the next zigzag
    input logic                                 term_valid,
    input logic [        1:0]                   term_column,
    input logic                                 term_left_odd,
    input logic [Parents-1:0][ProductWidth-1:0] terms,

    // Beats
    input np_beat_t beat_s2,

    // Initial message of each lane's four edges at stage 4
    output logic [Rows-1:0][NumEdges-1:0][MsgWidth-1:0] init_msg
);

  localparam int ParentCols = 3;

  typedef logic [ProductWidth-1:0] product_t;

  // The reset and the pass flag serve the bound checker alone
  logic unused_inputs;

  assign unused_inputs = ^{rst_n, beat_s2.last, beat_s2.second, beat_s2.descending};

  // ---------------------------------------------------------------------------
  // Spare and active parent terms
  // ---------------------------------------------------------------------------
  logic                                   swap;
  product_t [ParentCols-1:0][Parents-1:0] spare;
  logic                                   spare_left_odd;
  product_t [ParentCols-1:0][Parents-1:0] active;
  logic                                   left_odd;

  assign swap = beat_s2.valid && beat_s2.first;

  always_ff @(posedge clk) begin
    if (term_valid) begin
      spare[term_column] <= terms;
      spare_left_odd     <= term_left_odd;
    end
    if (swap) begin
      active   <= spare;
      left_odd <= spare_left_odd;
    end
  end

  // ---------------------------------------------------------------------------
  // Distance of each parent at stage 4
  // ---------------------------------------------------------------------------
  product_t                                             ramp_s3;
  logic     [ParentCols-1:0][Parents-1:0][MsgWidth-1:0] value_s4;

  always_ff @(posedge clk) begin
    ramp_s3 <= ProductWidth'(slope) * ProductWidth'(beat_s2.d);
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < ParentCols; c++) begin
      for (int p = 0; p < Parents; p++) begin
        product_t distance;
        distance = (ramp_s3 > active[c][p]) ? ramp_s3 - active[c][p] : active[c][p] - ramp_s3;
        value_s4[c][p] <= (distance > ProductWidth'(trunc)) ? MsgWidth'(trunc)
            : MsgWidth'(distance);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sender parents of each lane edge
  // ---------------------------------------------------------------------------
  function automatic int parent_column(input logic left_is_odd, input logic odd, input int step);
    int place;
    place = int'(left_is_odd) + int'(odd) + step + 2;
    return (place >> 1) - int'(left_is_odd);
  endfunction

  function automatic int parent_row(input logic y0_is_odd, input int r, input int step);
    int place;
    place = int'(y0_is_odd) + r + step + 2;
    return (place >> 1) - int'(y0_is_odd);
  endfunction

  function automatic logic [MsgWidth-1:0] parent_value(input int column, input int row);
    logic [MsgWidth-1:0] value;
    value = '0;
    for (int c = 0; c < ParentCols; c++) begin
      for (int p = 0; p < Parents; p++) begin
        if (c == column && p == row) begin
          value = value_s4[c][p];
        end
      end
    end
    return value;
  endfunction

  // The row above the top of the level has no parent, and its message is zero
  always_comb begin
    init_msg = '0;
    for (int r = 0; r < Rows; r++) begin
      logic odd;
      odd = (r % 2 == 1) ^ parity;
      for (int j = 0; j < NumEdges; j++) begin
        int   step_x;
        int   step_y;
        int   column;
        int   row;
        logic outside;
        step_x  = (j == int'(EdgeEast)) ? 1 : (j == int'(EdgeWest)) ? -1 : 0;
        step_y  = (j == int'(EdgeSouth)) ? 1 : (j == int'(EdgeNorth)) ? -1 : 0;
        column  = parent_column(left_odd, odd, step_x);
        row     = parent_row(y0_odd, r, step_y);
        outside = (first_row == '0) && (r + step_y < 0) && top;
        if (seeded && !outside) begin
          init_msg[r][j] = parent_value(column, row);
        end
      end
    end
  end

endmodule
