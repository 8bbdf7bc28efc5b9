// =============================================================================
// dgv_np_addr.sv
// Zigzag planner: ring bases, bank selects, edge flags
// =============================================================================

module dgv_np_addr
  import dgv_pkg::*;
  import dgv_np_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  np_tile_t                  tile,
    input  logic                      plan,
    input  logic     [FrontWidth-1:0] front,
    input  logic     [ IterWidth-1:0] level,
    input  logic     [ IterWidth-1:0] level_high,
    input  logic     [ DiagWidth-1:0] diag,
    input  logic                      follows_source,
    output logic                      zig_valid,
    output np_zig_t                   zig
);

  localparam int GlobalWidth = ColWidth + 1;

  typedef logic signed [GlobalWidth-1:0] global_t;

  logic unused_tile;

  assign unused_tile = ^tile;

  // ---------------------------------------------------------------------------
  // Stage 1: columns and bounds
  // ---------------------------------------------------------------------------
  column_t                         left;
  column_t     [              1:0] node_col;
  column_t     [PositionCount-1:0] pos_col;
  column_t                         cols;
  column_t                         need_col;
  global_t     [              1:0] node_global;
  logic signed [   FrontWidth+1:0] free_front;

  assign left = column_t'(front) - column_t'(level);
  assign cols = column_t'(tile.cols);

  always_comb begin
    for (int o = 0; o < 2; o++) begin
      node_col[o]    = left + column_t'(o);
      node_global[o] = global_t'(tile.x0) + global_t'(node_col[o]);
    end
    for (int i = 0; i < PositionCount; i++) begin
      pos_col[i] = left + column_t'(i - 1);
    end
    need_col   = (left + column_t'(1) < cols - column_t'(1)) ? left + column_t'(1) : cols - column_t'(1);
    free_front = $signed({2'b00, front}) + 1 - $signed((FrontWidth + 2)'(tile.iterations));
  end

  logic                        valid_1;
  column_t                     left_1;
  logic    [    IterWidth-1:0] level_1;
  logic    [              1:0] col_ok_1;
  logic    [              1:0] east_in_1;
  logic    [              1:0] west_in_1;
  logic    [              1:0] core_col_1;
  column_t [PositionCount-1:0] pos_col_1;
  column_t [              1:0] node_col_1;
  column_t                     need_col_1;
  column_t                     free_col_1;
  logic    [         XWidth:0] seed_need_1;
  logic                        step_last_1;
  logic    [    PairWidth-1:0] free_pairs_1;
  logic    [    DiagWidth-1:0] diag_1;
  logic                        follows_1;
  logic    [       XWidth-1:0] x_left_1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_1 <= 1'b0;
    end else begin
      valid_1 <= plan;
    end
  end

  always_ff @(posedge clk) begin
    if (plan) begin
      left_1       <= left;
      level_1      <= level;
      pos_col_1    <= pos_col;
      node_col_1   <= node_col;
      need_col_1   <= need_col;
      free_col_1   <= column_t'(free_front - (FrontWidth + 2)'(1));
      seed_need_1  <= (XWidth + 1)'((node_global[0] + global_t'(2)) >>> 1);
      step_last_1  <= (level == level_high);
      free_pairs_1 <= (free_front > 0) ? PairWidth'(free_front >>> 1) : '0;
      diag_1       <= diag;
      follows_1    <= follows_source;
      x_left_1     <= tile.x0 + XWidth'(left);
      for (int o = 0; o < 2; o++) begin
        col_ok_1[o] <= (node_col[o] >= 0) && (node_col[o] < cols);
        east_in_1[o] <= (node_col[o] < cols - column_t'(1));
        west_in_1[o] <= (node_col[o] > 0);
        core_col_1[o] <= (node_global[o] >= global_t'(tile.core_x0))
            && (node_global[o] <= global_t'(tile.core_x1));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: ring bases and bank selects
  // ---------------------------------------------------------------------------
  // A position's word for disparity d sits at (floor(x / 4) * L + d) mod 256 in
  // the bank of its row and floor(x / 2) parity; the live window never holds
  // more than 256 / L positions of one bank, so the natural wrap is the ring.
  logic [PositionCount-1:0][ MsgAddrWidth-1:0]      pos_base;
  logic [PositionCount-1:0]                         pos_parity;
  logic [              1:0][CostRingWidth-1:0]      pair_base;
  logic [              1:0][              1:0][1:0] bank_index;
  logic [              1:0][              1:0]      bank_active;
  logic [ LaneCntWidth-1:0]                         lanes;
  logic                                             centralized;

  assign centralized = level_1[0];

  always_comb begin
    for (int i = 0; i < PositionCount; i++) begin
      logic [MsgAddrWidth-1:0] group;
      group         = MsgAddrWidth'(pos_col_1[i] >>> 2);
      pos_base[i]   = MsgAddrWidth'(group * tile.disp_range[MsgAddrWidth-1:0]);
      pos_parity[i] = pos_col_1[i][1];
    end

    for (int o = 0; o < 2; o++) begin
      logic [CostRingWidth-1:0] pair;
      pair         = CostRingWidth'(node_col_1[o] >>> 1);
      pair_base[o] = tile.ring_base + CostRingWidth'(pair * CostRingWidth'(tile.groups));
    end

    for (int o = 0; o < 2; o++) begin
      for (int p = 0; p < 2; p++) begin
        if (centralized) begin
          bank_active[o][p] = (pos_parity[1+o] == p[0]);
          bank_index[o][p]  = 2'(1 + o);
        end else begin
          bank_active[o][p] = 1'b1;
          bank_index[o][p]  = (pos_parity[o] == p[0]) ? 2'(o) : 2'(o + 2);
        end
      end
    end

    // Valid lanes: every row when both columns hold tile nodes, else the rows
    // whose node falls in the one column inside
    if (col_ok_1 == 2'b11) begin
      lanes = LaneCntWidth'(tile.rows);
    end else if (col_ok_1 == 2'b00) begin
      lanes = '0;
    end else if (col_ok_1[0] ^ tile.parity) begin
      lanes = LaneCntWidth'((tile.rows + (RowWidth + 1)'(1)) >> 1);
    end else begin
      lanes = LaneCntWidth'(tile.rows >> 1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      zig_valid <= 1'b0;
    end else if (plan) begin
      zig_valid <= 1'b0;
    end else if (valid_1) begin
      zig_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_1) begin
      zig.left        <= left_1;
      zig.x_left      <= x_left_1;
      zig.level       <= level_1;
      zig.centralized <= centralized;
      zig.first_level <= (level_1 == IterWidth'(1));
      zig.final_level <= (level_1 >= tile.iterations - IterWidth'(1));
      zig.col_ok      <= col_ok_1;
      zig.east_in     <= east_in_1;
      zig.west_in     <= west_in_1;
      zig.core_col    <= core_col_1;
      zig.pos_base    <= pos_base;
      zig.pos_parity  <= pos_parity;
      zig.bank_index  <= bank_index;
      zig.bank_active <= bank_active;
      zig.pair_base   <= pair_base;
      zig.col_half    <= {node_col_1[1][0], node_col_1[0][0]};
      zig.need_pairs  <= PairWidth'(need_col_1 >>> 1) + PairWidth'(1);
      zig.need_col    <= need_col_1;
      zig.free_col    <= free_col_1;
      zig.seed_need   <= seed_need_1;
      zig.step_last   <= step_last_1;
      zig.free_pairs  <= free_pairs_1;
      zig.diag        <= diag_1;
      zig.norm_bypass <= follows_1;
      zig.prefetch    <= (level_1 != IterWidth'(1)) && !follows_1;
      zig.lanes       <= lanes;
      zig.descending  <= 1'b0;
      zig.tile_last   <= 1'b0;
    end
  end

endmodule
