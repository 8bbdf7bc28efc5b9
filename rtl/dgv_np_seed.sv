// =============================================================================
// dgv_np_seed.sv
// Seed window and seeded initial messages
// =============================================================================

// The initial message min(s * |d - seed|, K) is formed as min(|s * d - s * seed|, K),
// so the window keeps s * seed for every parent and one product s * d serves
// every lane. Seeds are taken as at most 127, the largest winner at L = 128.
module dgv_np_seed
  import dgv_pkg::*;
  import dgv_np_pkg::*;
#(
    parameter int Rows = NumPe
) (
    input logic clk,
    input logic rst_n,

    // Parent columns of the boundary unit
    input  logic                               seed_valid,
    output logic                               seed_ready,
    input  logic [  XWidth-1:0]                seed_col,
    input  logic [SeedRows-1:0][SeedWidth-1:0] seed_data,

    // Tiles
    input np_tile_t tile,
    input logic     start,
    input logic     promote,
    input logic     tile_active,
    input logic     flushing,

    // Zigzag gate and progress
    input  np_zig_t plan_zig,
    input  logic    launch,
    output logic    plan_ok,

    // Beats
    input np_zig_t  zig_cost,
    input np_beat_t beat_s1,
    input np_beat_t beat_s2,
    input np_beat_t beat_s3,
    input np_zig_t  zig_s4,

    // Initial message of each lane's four edges at stage 4
    output logic [NumPe-1:0][NumEdges-1:0][MsgWidth-1:0] seed_msg
);

  localparam int ProductWidth = SlopeWidth + DispIdxWidth;
  localparam int WindowDepth = 32;
  localparam int WindowWidth = $clog2(WindowDepth);
  localparam int ParentCols = 3;
  localparam int EntryWidth = $clog2(SeedRows);
  localparam int ParentWidth = XWidth;

  typedef logic [ProductWidth-1:0] product_t;
  typedef logic signed [ColWidth+1:0] wide_t;

  function automatic wide_t wide(input logic [XWidth-1:0] value);
    return wide_t'({1'b0, value});
  endfunction

  logic unused_inputs;

  assign unused_inputs = ^{tile, plan_zig, zig_cost, beat_s1, beat_s2, beat_s3, zig_s4, seed_col};

  // ---------------------------------------------------------------------------
  // Tile geometry of the window
  // ---------------------------------------------------------------------------
  logic [ParentWidth-1:0] first_parent;
  logic [ParentWidth-1:0] last_parent;

  always_comb begin
    logic [XWidth:0] west;
    logic [XWidth:0] east;
    west = (tile.x0 == '0) ? '0 : (XWidth + 1)'(tile.x0) - 1;
    east = (XWidth + 1)'(tile.x0) + (XWidth + 1)'(tile.cols);
    if (east > (XWidth + 1)'(tile.level_width) - 1) begin
      east = (XWidth + 1)'(tile.level_width) - 1;
    end
    first_parent = ParentWidth'(west >> 1);
    last_parent  = ParentWidth'(east >> 1);
  end

  // ---------------------------------------------------------------------------
  // Writer: one product a cycle into a staging word, then one RAM write
  // ---------------------------------------------------------------------------
  logic                                     load;
  logic                                     busy;
  logic [ EntryWidth-1:0]                   entry;
  logic [   SeedRows-1:0][   SeedWidth-1:0] staged;
  logic [   SeedRows-1:0][ProductWidth-1:0] products;
  logic [ParentWidth-1:0]                   staged_col;
  logic                                     write_en;
  logic [  ParentWidth:0]                   written;
  logic [  ParentWidth:0]                   expected;
  logic [  ParentWidth:0]                   base;
  logic [  ParentWidth:0]                   base_target;
  logic                                     room;

  assign room = (expected < base + (ParentWidth + 1)'(WindowDepth));
  assign seed_ready = !flushing && tile_active && !load && tile.seeded && !busy && !write_en
      && room && (expected <= (ParentWidth + 1)'(last_parent));

  always_ff @(posedge clk) begin
    if (!rst_n || flushing) begin
      load     <= 1'b0;
      busy     <= 1'b0;
      write_en <= 1'b0;
    end else begin
      load     <= start || promote;
      write_en <= busy && (entry == EntryWidth'(SeedRows - 1));
      if (seed_valid && seed_ready) begin
        busy  <= 1'b1;
        entry <= '0;
      end else if (busy) begin
        entry <= entry + 1;
        if (entry == EntryWidth'(SeedRows - 1)) begin
          busy <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seed_valid && seed_ready) begin
      staged     <= seed_data;
      staged_col <= ParentWidth'(expected);
    end else if (busy) begin
      staged <= staged >> SeedWidth;
    end
    if (busy) begin
      logic [DispIdxWidth-1:0] seed;
      seed = (staged[0] > SeedWidth'(MaxDisp - 1)) ? DispIdxWidth'(MaxDisp - 1)
          : DispIdxWidth'(staged[0]);
      products <= {ProductWidth'(tile.slope) * ProductWidth'(seed), products[SeedRows-1:1]};
    end
  end

  // Columns written and columns dropped
  always_ff @(posedge clk) begin
    if (!rst_n || flushing) begin
      written     <= '0;
      expected    <= '0;
      base        <= '0;
      base_target <= '0;
    end else if (load) begin
      written     <= (ParentWidth + 1)'(first_parent);
      expected    <= (ParentWidth + 1)'(first_parent);
      base        <= (ParentWidth + 1)'(first_parent);
      base_target <= (ParentWidth + 1)'(first_parent);
    end else begin
      if (seed_valid && seed_ready) begin
        expected <= expected + 1;
      end
      if (write_en) begin
        written <= (ParentWidth + 1)'(staged_col) + 1;
      end

      // Zigzags still to launch hold no node west of x0 + F - T
      if (launch) begin
        logic signed [ColWidth+1:0] west;
        west = wide(tile.x0) + wide_t'(plan_zig.left) + wide_t'({1'b0, plan_zig.level}) -
            wide_t'({1'b0, tile.iterations}) - wide_t'(1);
        if (west > wide_t'({1'b0, base_target, 1'b0})) begin
          base_target <= (ParentWidth + 1)'(west >>> 1);
        end
      end
      if (base < base_target) begin
        base <= base_target;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Launch gate: the parent columns of every sender of the zigzag
  // ---------------------------------------------------------------------------
  // The zigzag brings its east senders' parent column, and the tile's last
  // parent is registered, because the gate is on the path to every launch
  // register. A new tile launches no zigzag in its first cycle.
  logic [ParentWidth-1:0] last_parent_q;

  always_ff @(posedge clk) begin
    last_parent_q <= last_parent;
  end

  always_comb begin
    logic [ParentWidth:0] need;
    need = plan_zig.seed_need;
    if (need > (ParentWidth + 1)'(last_parent_q)) begin
      need = (ParentWidth + 1)'(last_parent_q);
    end
    plan_ok = !tile.seeded || (written > need);
  end

  // ---------------------------------------------------------------------------
  // Window RAM: one parent column a word
  // ---------------------------------------------------------------------------
  logic [ParentWidth-1:0]                                     zig_parent;
  logic [            1:0]                                     read_step;
  logic                                                       read_en;
  logic [WindowWidth-1:0]                                     read_addr;
  logic [   SeedRows-1:0][ProductWidth-1:0]                   read_data;
  logic                                                       read_valid;
  logic [            1:0]                                     read_index;
  logic [ ParentCols-1:0][    SeedRows-1:0][ProductWidth-1:0] parent;

  dgv_ram_1r1w #(
      .Width(SeedRows * ProductWidth),
      .Depth(WindowDepth)
  ) u_window (
      .clk       (clk),
      .write_en  (write_en),
      .write_addr(staged_col[WindowWidth-1:0]),
      .write_data(products),
      .write_mask('1),
      .read_en   (read_en),
      .read_addr (read_addr),
      .read_data (read_data)
  );

  // The three parent columns of a zigzag are read in the cycles after its
  // launch, which the previous zigzag's first pass has left. A parent column
  // west of the image wraps to a word that no lane uses.
  logic [1:0] issue_index;

  always_comb begin
    logic signed [ColWidth+1:0] west;
    west = wide(tile.x0) + wide_t'(zig_cost.left) - wide_t'(1);
    zig_parent = ParentWidth'(west >>> 1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_step  <= '0;
      read_en    <= 1'b0;
      read_valid <= 1'b0;
    end else begin
      read_en    <= 1'b0;
      read_valid <= read_en;
      if (launch && tile.seeded) begin
        read_step <= 2'd1;
      end else if (read_step != '0) begin
        read_en   <= 1'b1;
        read_step <= (read_step == 2'(ParentCols)) ? '0 : read_step + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_step != '0) begin
      read_addr   <= WindowWidth'(zig_parent + ParentWidth'(read_step - 1));
      issue_index <= read_step - 1;
    end
    read_index <= issue_index;
    if (read_valid) begin
      parent[read_index] <= read_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Values of every parent at each beat
  // ---------------------------------------------------------------------------
  product_t                                              ramp_s3;
  logic     [ParentCols-1:0][SeedRows-1:0][MsgWidth-1:0] value_s4;

  always_ff @(posedge clk) begin
    ramp_s3 <= ProductWidth'(tile.slope) * ProductWidth'(beat_s2.d);
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < ParentCols; c++) begin
      for (int e = 0; e < SeedRows; e++) begin
        product_t distance;
        distance = (ramp_s3 > parent[c][e]) ? ramp_s3 - parent[c][e] : parent[c][e] - ramp_s3;
        value_s4[c][e] <= (distance > ProductWidth'(tile.trunc)) ? MsgWidth'(tile.trunc)
            : MsgWidth'(distance);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lane and edge selection at stage 4
  // ---------------------------------------------------------------------------
  // Parent column of a sender, counted from the zigzag's first one, from the
  // parity of the zigzag's left column, the lane's column and the step
  function automatic int parent_column(input logic left_odd, input logic odd, input int step);
    int place;
    place = int'(left_odd) + int'(odd) + step + 2;
    return place / 2 - int'(left_odd);
  endfunction

  // Parent row of a sender, counted from the window's first one
  function automatic int parent_row(input logic top, input logic y0_odd, input int r,
                                    input int step);
    int place;
    place = int'(y0_odd) + r + step + 2;
    return place / 2 - (top ? 1 : int'(y0_odd));
  endfunction

  function automatic logic [MsgWidth-1:0] window_value(input int c, input int e);
    logic [MsgWidth-1:0] value;
    value = '0;
    for (int column = 0; column < ParentCols; column++) begin
      for (int row = 0; row < SeedRows; row++) begin
        if (c == column && e == row) begin
          value = value_s4[column][row];
        end
      end
    end
    return value;
  endfunction

  always_comb begin
    logic left_odd;
    logic top;
    left_odd = tile.x0[0] ^ zig_s4.left[0];
    top      = (tile.y0 == '0);
    seed_msg = '0;
    for (int r = 0; r < Rows; r++) begin
      logic odd;
      odd = (r % 2 == 1) ^ tile.parity;
      for (int j = 0; j < NumEdges; j++) begin
        int c0;
        int c1;
        int e0;
        int e1;
        int step_x;
        int step_y;
        step_x = (j == int'(EdgeEast)) ? 1 : (j == int'(EdgeWest)) ? -1 : 0;
        step_y = (j == int'(EdgeSouth)) ? 1 : (j == int'(EdgeNorth)) ? -1 : 0;
        c0 = parent_column(1'b0, odd, step_x);
        c1 = parent_column(1'b1, odd, step_x);
        e0 = parent_row(top, 1'b0, r, step_y);
        e1 = parent_row(top, 1'b1, r, step_y);
        if (left_odd) begin
          if (tile.y0[0]) begin
            seed_msg[r][j] = window_value(c1, e1);
          end else begin
            seed_msg[r][j] = window_value(c1, e0);
          end
        end else begin
          if (tile.y0[0]) begin
            seed_msg[r][j] = window_value(c0, e1);
          end else begin
            seed_msg[r][j] = window_value(c0, e0);
          end
        end
      end
    end
  end

endmodule
