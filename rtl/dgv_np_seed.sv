// =============================================================================
// dgv_np_seed.sv
// Seed window and parent terms of the lane groups
// =============================================================================

// The initial message min(s * |d - seed|, K) is formed as min(|s * d - s * seed|, K),
// so the window keeps s * seed for every parent. Seeds are taken as at most
// 127, the largest winner at L = 128.
module dgv_np_seed
  import dgv_pkg::*;
  import dgv_np_pkg::*;
#(
    parameter int Rows = NumPe,

    localparam int ProductWidth = SlopeWidth + DispIdxWidth,
    localparam int Groups       = Rows / GroupRows,
    localparam int GroupParents = GroupRows / 2 + 2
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
    input  logic     plan_valid,
    input  np_zig_t  plan_zig,
    input  logic     launch,
    output logic     plan_ok,
    input  np_beat_t beat_s2,

    // Parent terms of the next zigzag, one parent column a beat
    output logic                                                  term_valid,
    output logic [       1:0]                                     term_column,
    output logic                                                  term_left_odd,
    output logic [Groups-1:0][GroupParents-1:0][ProductWidth-1:0] terms
);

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

  assign unused_inputs = ^{tile, plan_zig, beat_s2, seed_col};

  if (Groups * GroupRows != Rows) begin : g_bad_rows
    $error("dgv_np_seed: Rows %0d is not a multiple of GroupRows %0d", Rows, GroupRows);
  end

  // ---------------------------------------------------------------------------
  // Tile geometry of the window
  // ---------------------------------------------------------------------------
  // The tile changes on the edge that ends a start or promote cycle, and load
  // keeps the writer shut in the cycle after, so the registered last parent is
  // current in every cycle that seed_ready can be asserted.
  logic [ParentWidth-1:0] first_parent;
  logic [ParentWidth-1:0] last_parent;
  logic [ParentWidth-1:0] last_parent_q;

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

  always_ff @(posedge clk) begin
    last_parent_q <= last_parent;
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
  logic [  ParentWidth:0]                   window_end;
  logic                                     room;

  assign room = (expected < window_end);
  assign seed_ready = !flushing && tile_active && !load && tile.seeded && !busy && !write_en
      && room && (expected <= (ParentWidth + 1)'(last_parent_q));

  always_ff @(posedge clk) begin
    if (!rst_n || flushing) begin
      load     <= 1'b0;
      busy     <= 1'b0;
      entry    <= '0;
      write_en <= 1'b0;
    end else begin
      load     <= start || promote;
      write_en <= busy && (entry == EntryWidth'(SeedRows - 1));
      entry    <= busy ? entry + 1 : '0;
      if (seed_valid && seed_ready) begin
        busy <= 1'b1;
      end else if (busy && (entry == EntryWidth'(SeedRows - 1))) begin
        busy <= 1'b0;
      end
    end
  end

  // The staging word follows the port whenever the writer is idle, and only
  // its value in the accepting cycle is ever used. This keeps the handshake
  // off the enable of every staging flop.
  always_ff @(posedge clk) begin
    if (!busy) begin
      staged     <= seed_data;
      staged_col <= ParentWidth'(expected);
    end else begin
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
      window_end  <= (ParentWidth + 1)'(WindowDepth);
    end else if (load) begin
      written     <= (ParentWidth + 1)'(first_parent);
      expected    <= (ParentWidth + 1)'(first_parent);
      base        <= (ParentWidth + 1)'(first_parent);
      base_target <= (ParentWidth + 1)'(first_parent);
      window_end  <= (ParentWidth + 1)'(first_parent) + (ParentWidth + 1)'(WindowDepth);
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
        base       <= base_target;
        window_end <= base_target + (ParentWidth + 1)'(WindowDepth);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Launch gate
  // ---------------------------------------------------------------------------
  // The parent columns of a zigzag are read once the window holds its east
  // senders' parent column and the zigzag launched before it has moved its own
  // terms out of the groups' spare set. The zigzag launches once its last
  // column is read, so the gate on every launch register is a flop.
  logic       top;
  logic       window_ok;
  logic       swap_pending;
  logic       fetch;
  logic       loaded;
  logic [1:0] read_step;

  always_ff @(posedge clk) begin
    top <= (tile.y0 == '0);
  end

  always_comb begin
    logic [ParentWidth:0] need;
    need = plan_zig.seed_need;
    if (need > (ParentWidth + 1)'(last_parent_q)) begin
      need = (ParentWidth + 1)'(last_parent_q);
    end
    window_ok = (written > need);
  end

  assign fetch = plan_valid && tile.seeded && window_ok && !swap_pending && !loaded
      && (read_step == '0) && !flushing;
  assign plan_ok = !tile.seeded || loaded;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      swap_pending <= 1'b0;
    end else if (launch) begin
      swap_pending <= 1'b1;
    end else if (beat_s2.valid && beat_s2.first) begin
      swap_pending <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Window RAM: one parent column a word
  // ---------------------------------------------------------------------------
  logic [ParentWidth-1:0]                   zig_parent;
  logic                                     left_odd;
  logic                                     read_en;
  logic [WindowWidth-1:0]                   read_addr;
  logic [   SeedRows-1:0][ProductWidth-1:0] read_data;
  logic                                     read_valid;
  logic [            1:0]                   issue_column;
  logic [            1:0]                   read_column;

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

  // A parent column west of the image wraps to a word that no lane uses
  always_comb begin
    logic signed [ColWidth+1:0] west;
    west = wide(tile.x0) + wide_t'(plan_zig.left) - wide_t'(1);
    zig_parent = ParentWidth'(west >>> 1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flushing) begin
      read_step <= '0;
      loaded    <= 1'b0;
    end else begin
      if (fetch) begin
        read_step <= 2'd1;
      end else if (read_step != '0) begin
        read_step <= (read_step == 2'(ParentCols)) ? '0 : read_step + 1;
      end
      if (launch || start || promote) begin
        loaded <= 1'b0;
      end else if (read_step == 2'(ParentCols)) begin
        loaded <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_en    <= 1'b0;
      read_valid <= 1'b0;
    end else begin
      read_en    <= (read_step != '0);
      read_valid <= read_en;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch) begin
      left_odd <= tile.x0[0] ^ plan_zig.left[0];
    end
    if (read_step != '0) begin
      read_addr    <= WindowWidth'(zig_parent + ParentWidth'(read_step - 1));
      issue_column <= read_step - 1;
    end
    read_column <= issue_column;
  end

  // ---------------------------------------------------------------------------
  // Parent rows of each group
  // ---------------------------------------------------------------------------
  // Group g takes window entries from 4g, or from 4g - 1 in a tile at the top
  // of the level, where entry 0 is parent row 0. Entry -1 goes out as zero.
  function automatic product_t window_entry(input logic [SeedRows-1:0][ProductWidth-1:0] column,
                                            input int index);
    product_t value;
    value = '0;
    for (int e = 0; e < SeedRows; e++) begin
      if (e == index) begin
        value = column[e];
      end
    end
    return value;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      term_valid <= 1'b0;
    end else begin
      term_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      term_column   <= read_column;
      term_left_odd <= left_odd;
      for (int g = 0; g < Groups; g++) begin
        for (int p = 0; p < GroupParents; p++) begin
          terms[g][p] <= top ? window_entry(read_data, g * GroupRows / 2 + p - 1) :
              window_entry(read_data, g * GroupRows / 2 + p);
        end
      end
    end
  end

endmodule
