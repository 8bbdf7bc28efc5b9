// =============================================================================
// dgv_select_layout.sv  Output map rows for one tile
// =============================================================================

// The raw maps and the seed maps lie in the scratch area behind the boundary
// buffers of every level, so their offsets follow from the job's tile grids.
// They are worked out with one shift-add multiplier and one restoring divider,
// a bit per cycle, and kept until a tile comes with other job fields, so only
// the first tile of a job waits for them. Every tile then takes two multiplies
// for the address of its first core row.
module dgv_select_layout
  import dgv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic                                     start,
    input logic      [      XWidth-1:0]             frame_width,
    input logic      [      YWidth-1:0]             frame_height,
    input algo_e                                    algorithm,
    input logic      [  LevelWidth-1:0]             levels,
    input logic                                     half_res,
    input logic      [DispCntWidth-1:0]             disp_range,
    input logic      [   NumLevels-1:0][XWidth-1:0] tile_widths,
    input logic      [OverlapWidth-1:0]             overlap,
    input addr_t                                    scratch_base,
    input addr_t                                    map_disp_base,
    input logic      [ StrideWidth-1:0]             map_disp_stride,
    input addr_t                                    map_conf_base,
    input logic      [ StrideWidth-1:0]             map_conf_stride,
    input logic      [  LevelWidth-1:0]             level,
    input out_kind_e                                out_kind,
    input logic      [      YWidth-1:0]             first_row,

    output logic                    ready,
    output addr_t                   disp_row,
    output logic  [StrideWidth-1:0] disp_stride,
    output addr_t                   conf_row,
    output logic  [StrideWidth-1:0] conf_stride
);

  localparam int FactorWidth = 13;
  localparam int MulWidth = 32;
  localparam int RowSplit = 20;
  localparam int DivWidth = 13;
  localparam int StepWidth = $clog2(FactorWidth + 1);
  localparam int PageBits = 12;
  localparam int RowAlignBits = 4;
  localparam int RecordShift = 4;
  localparam int CountWidth8 = 8;
  localparam int KeyWidth      = XWidth + YWidth + 2 + LevelWidth + 1 + DispCntWidth
                               + NumLevels * XWidth + OverlapWidth;

  typedef enum logic [4:0] {
    StateIdle,
    StateLevel,
    StateTilesX,
    StateTilesY,
    StateVertical,
    StateVerticalRecords,
    StateVerticalAdd,
    StateHorizontal,
    StateHorizontalWidth,
    StateHorizontalRecords,
    StateHorizontalAdd,
    StateSeedFirst,
    StateSeed,
    StateSeedAdd,
    StateRaw,
    StateRawAdd,
    StateDispRow,
    StateDispLow,
    StateDispHigh,
    StateConfLow,
    StateConfHigh,
    StateDone
  } state_e;

  state_e state_q;

  // The offsets are whole pages, so their total is kept as a page count and an
  // addend's rounding up to a page is a carry into it. This keeps the rounding
  // add and the total's add from running in series.
  localparam int PageCountWidth = AddrWidth - PageBits;

  function automatic logic [PageCountWidth-1:0] add_pages(logic [PageCountWidth-1:0] total,
                                                          addr_t bytes);
    logic [PageCountWidth-1:0] whole;
    logic                      part;
    whole = bytes[AddrWidth-1:PageBits];
    part  = |bytes[PageBits-1:0];
    return total + whole + PageCountWidth'(part);
  endfunction

  function automatic addr_t pad_row(addr_t bytes);
    return (bytes + addr_t'((1 << RowAlignBits) - 1)) & ~addr_t'((1 << RowAlignBits) - 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Job geometry
  // ---------------------------------------------------------------------------
  logic                  finest;
  logic [LevelWidth-1:0] last_level;
  logic                  exchange;
  logic [           4:0] record_units;
  logic [LevelWidth-1:0] level_q;
  logic [    XWidth-1:0] level_width;
  logic [    YWidth-1:0] level_height;
  logic [    XWidth-1:0] tile_width;
  logic [    XWidth-1:0] tile_height;
  logic [           2:0] height_shift;

  assign finest = half_res;
  assign last_level = LevelWidth'(finest) + ((algorithm == AlgoHierarchical) ? levels - 1'b1 : '0);
  assign exchange = (algorithm == AlgoTile) || (algorithm == AlgoHierarchical);

  // R = 16 * ceil((L + 1) / 8) bytes per boundary record
  assign record_units = 5'(({1'b0, disp_range} + 9'd8) >> 3);

  // The level terms are registered from level_q, so they lag it by a cycle.
  // The sequence holds for that cycle after every level change (level_wait_q)
  // so that the divider and multiplier operands start from registers.
  typedef struct packed {
    logic [XWidth-1:0] level_width;
    logic [YWidth-1:0] level_height;
    logic [XWidth-1:0] tile_width;
    logic [XWidth-1:0] tile_height;
    logic [2:0]        height_shift;
  } geometry_t;

  geometry_t geometry_q;
  logic      level_wait_q;

  function automatic geometry_t level_geometry(logic [LevelWidth-1:0] at_level);
    geometry_t            terms;
    logic      [XWidth:0] width_round;
    logic      [YWidth:0] height_round;
    width_round        = {1'b0, frame_width} + (XWidth + 1)'((1 << at_level) - 1);
    height_round       = {1'b0, frame_height} + (YWidth + 1)'((1 << at_level) - 1);
    terms.level_width  = XWidth'(width_round >> at_level);
    terms.level_height = YWidth'(height_round >> at_level);
    terms.tile_width   = '0;
    for (int index = 0; index < NumLevels; index++) begin
      if (at_level == LevelWidth'(index)) terms.tile_width = tile_widths[index];
    end
    case (at_level)
      3'd0, 3'd1: begin
        terms.tile_height  = XWidth'(TileHeight[0]);
        terms.height_shift = 3'd7;
      end
      3'd2: begin
        terms.tile_height  = XWidth'(TileHeight[2]);
        terms.height_shift = 3'd6;
      end
      3'd3: begin
        terms.tile_height  = XWidth'(TileHeight[3]);
        terms.height_shift = 3'd5;
      end
      default: begin
        terms.tile_height  = XWidth'(TileHeight[4]);
        terms.height_shift = 3'd4;
      end
    endcase
    return terms;
  endfunction

  always_ff @(posedge clk) begin
    geometry_q <= level_geometry(level_q);
  end

  assign level_width  = geometry_q.level_width;
  assign level_height = geometry_q.level_height;
  assign tile_width   = geometry_q.tile_width;
  assign tile_height  = geometry_q.tile_height;
  assign height_shift = geometry_q.height_shift;

  // ---------------------------------------------------------------------------
  // Multiplier and divider
  // ---------------------------------------------------------------------------
  // Every multiplicand of an accepted job fits 32 bits
  logic                    mul_start;
  logic  [   MulWidth-1:0] mul_a;
  logic  [FactorWidth-1:0] mul_b;
  logic  [   MulWidth-1:0] mul_a_q;
  logic  [   MulWidth-1:0] mul_addend_q;
  logic  [   MulWidth-1:0] high_q;
  logic  [FactorWidth-1:0] low_q;
  logic  [     MulWidth:0] partial_sum;
  addr_t                   product_q;
  logic  [  StepWidth-1:0] mul_steps_q;
  logic                    mul_busy;

  assign mul_busy    = (mul_steps_q != '0);
  assign product_q   = addr_t'({high_q, low_q});
  assign partial_sum = {1'b0, high_q} + {1'b0, mul_addend_q};

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      mul_steps_q <= '0;
    end else if (mul_start) begin
      mul_steps_q <= StepWidth'(FactorWidth);
    end else if (mul_busy) begin
      mul_steps_q <= mul_steps_q - 1'b1;
    end
  end

  // Least significant factor bit first; the low product bits shift in where
  // the factor bits shift out
  always_ff @(posedge clk) begin
    if (mul_start) begin
      mul_a_q <= mul_a;
      high_q  <= '0;
      low_q   <= mul_b;
    end else if (mul_busy) begin
      high_q <= partial_sum[MulWidth:1];
      low_q  <= {partial_sum[0], low_q[FactorWidth-1:1]};
    end
  end

  // Each step's addend is gated a cycle early from the factor bit that comes
  // next, so the adder starts from a register instead of a row of 32 gates
  // on low_q[0].
  always_ff @(posedge clk) begin
    if (mul_start) begin
      mul_addend_q <= mul_b[0] ? mul_a : '0;
    end else if (mul_busy) begin
      mul_addend_q <= low_q[1] ? mul_a_q : '0;
    end
  end

  logic                 div_start;
  logic [ DivWidth-1:0] div_dividend;
  logic [ DivWidth-1:0] div_divisor;
  logic [ DivWidth-1:0] divisor_q;
  logic [ DivWidth-1:0] quotient_q;
  logic [ DivWidth-1:0] remainder_q;
  logic [StepWidth-1:0] div_steps_q;
  logic                 div_busy;
  logic [   DivWidth:0] partial;
  logic [   DivWidth:0] difference;

  assign div_busy   = (div_steps_q != '0);
  assign partial    = {remainder_q, quotient_q[DivWidth-1]};
  assign difference = partial - {1'b0, divisor_q};

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      div_steps_q <= '0;
    end else if (div_start) begin
      div_steps_q <= StepWidth'(DivWidth);
    end else if (div_busy) begin
      div_steps_q <= div_steps_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (div_start) begin
      divisor_q   <= div_divisor;
      quotient_q  <= div_dividend;
      remainder_q <= '0;
    end else if (div_busy) begin
      remainder_q <= difference[DivWidth] ? partial[DivWidth-1:0] : difference[DivWidth-1:0];
      quotient_q  <= {quotient_q[DivWidth-2:0], !difference[DivWidth]};
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // Tile counts per axis: 1 if the level fits one tile, else
  // ceil((S - OV) / (Z - OV))
  logic  [       CountWidth8-1:0] tiles_x_q;
  logic  [       CountWidth8-1:0] tiles_y_q;
  logic  [    PageCountWidth-1:0] total_pages_q;
  addr_t                          seed_offset_q     [NumLevels];
  addr_t                          raw_offset_q;
  addr_t                          raw_conf_offset_q;
  logic                           cached_q;
  logic  [          KeyWidth-1:0] key_q;
  logic  [          KeyWidth-1:0] key;
  logic                           cache_hit;
  logic                           fits_x;
  logic                           fits_y;
  logic  [          DivWidth-1:0] pitch_x;
  logic  [          DivWidth-1:0] pitch_y;
  logic                           busy;
  logic  [       CountWidth8-1:0] tiles_y_now;
  addr_t                          disp_base;
  addr_t                          conf_base;
  addr_t                          base_q;
  addr_t                          scratch_addend;
  logic  [          RowSplit+1:0] low_sum_q;
  logic  [AddrWidth-RowSplit-1:0] row_high;
  logic  [    PageCountWidth-1:0] page_sum;

  assign fits_x = level_width <= tile_width;
  assign fits_y = XWidth'(level_height) <= tile_height;
  assign pitch_x = DivWidth'(tile_width) - DivWidth'(overlap);
  assign pitch_y = DivWidth'(tile_height) - DivWidth'(overlap);
  assign busy = mul_busy || div_busy || level_wait_q;

  // The row address is added in two halves over two cycles
  assign row_high = base_q[AddrWidth-1:RowSplit] + product_q[AddrWidth-1:RowSplit]
                  + scratch_addend[AddrWidth-1:RowSplit]
                  + (AddrWidth - RowSplit)'(low_sum_q[RowSplit+1:RowSplit]);
  assign tiles_y_now = fits_y ? CountWidth8'(1) : CountWidth8'(quotient_q);

  // Every offset goes through this one adder. The boundary records take their
  // pages twice, so they are added in their own state and again in the next,
  // which keeps an operand select by state out of the adder's path.
  assign page_sum = add_pages(total_pages_q, product_q);

  // Job fields the offsets depend on
  assign key = {
    frame_width, frame_height, algorithm, levels, half_res, disp_range, tile_widths, overlap
  };
  assign cache_hit = cached_q && key_q == key;

  always_comb begin
    mul_start    = 1'b0;
    mul_a        = '0;
    mul_b        = '0;
    div_start    = 1'b0;
    div_dividend = DivWidth'(level_width) - DivWidth'(overlap) + pitch_x - 1'b1;
    div_divisor  = pitch_x;
    if (!busy) begin
      unique case (state_q)
        StateLevel: begin
          div_start = !fits_x;
        end
        StateTilesX: begin
          div_start    = !fits_y;
          div_dividend = DivWidth'(level_height) - DivWidth'(overlap) + pitch_y - 1'b1;
          div_divisor  = pitch_y;
        end
        StateTilesY: begin
          mul_start = 1'b1;
          mul_a     = MulWidth'(addr_t'(tiles_x_q) - 1'b1);
          mul_b     = FactorWidth'(tiles_y_now);
        end
        StateVertical: begin
          mul_start = 1'b1;
          mul_a     = MulWidth'(product_q << (32'(height_shift) + RecordShift));
          mul_b     = FactorWidth'(record_units);
        end
        StateVerticalAdd: begin
          mul_start = 1'b1;
          mul_a     = MulWidth'(addr_t'(tiles_y_q) - 1'b1);
          mul_b     = FactorWidth'(tiles_x_q);
        end
        StateHorizontal: begin
          mul_start = 1'b1;
          mul_a     = MulWidth'(product_q << (1 + RecordShift));
          mul_b     = FactorWidth'(tile_width);
        end
        StateHorizontalWidth: begin
          mul_start = 1'b1;
          mul_a     = MulWidth'(product_q);
          mul_b     = FactorWidth'(record_units);
        end
        StateSeed: begin
          mul_start = 1'b1;
          mul_a     = MulWidth'(pad_row(addr_t'(level_width)));
          mul_b     = FactorWidth'(level_height);
        end
        StateRaw: begin
          mul_start = 1'b1;
          mul_a     = MulWidth'(pad_row(addr_t'(level_width) << 1));
          mul_b     = FactorWidth'(level_height);
        end
        StateDispRow: begin
          mul_start = 1'b1;
          mul_a     = MulWidth'(addr_t'(disp_stride));
          mul_b     = FactorWidth'(first_row);
        end
        StateDispHigh: begin
          mul_start = 1'b1;
          mul_a     = MulWidth'(addr_t'(conf_stride));
          mul_b     = FactorWidth'(first_row);
        end
        default: begin
        end
      endcase
    end
  end

  // A state starts its operation as it is left, and the next state waits for
  // the result
  always_ff @(posedge clk) begin
    logic [LevelWidth-1:0] next_level;
    next_level = level_q;
    if (!rst_n || flush) begin
      state_q <= StateIdle;
      if (!rst_n) next_level = '0;
    end else if (start) begin
      if (out_kind == OutMaps || cache_hit) begin
        state_q <= StateDispRow;
      end else begin
        state_q <= exchange ? StateLevel : StateSeedFirst;
      end
      next_level = (out_kind == OutSeed && cache_hit) ? level : LevelWidth'(finest);
      total_pages_q <= '0;
    end else if (!busy) begin
      unique case (state_q)
        StateIdle, StateDone: begin
        end
        StateLevel: begin
          state_q   <= StateTilesX;
          tiles_x_q <= CountWidth8'(1);
        end
        StateTilesX: begin
          state_q <= StateTilesY;
          if (!fits_x) tiles_x_q <= CountWidth8'(quotient_q);
        end
        StateTilesY: begin
          state_q   <= StateVertical;
          tiles_y_q <= tiles_y_now;
        end
        StateVertical: begin
          state_q <= StateVerticalRecords;
        end
        StateVerticalRecords: begin
          state_q       <= StateVerticalAdd;
          total_pages_q <= page_sum;
        end
        StateVerticalAdd: begin
          state_q       <= StateHorizontal;
          total_pages_q <= page_sum;
        end
        StateHorizontal: begin
          state_q <= StateHorizontalWidth;
        end
        StateHorizontalWidth: begin
          state_q <= StateHorizontalRecords;
        end
        StateHorizontalRecords: begin
          state_q       <= StateHorizontalAdd;
          total_pages_q <= page_sum;
        end
        StateHorizontalAdd: begin
          total_pages_q <= page_sum;
          if (level_q == last_level) begin
            state_q <= StateSeedFirst;
          end else begin
            state_q <= StateLevel;
            next_level = level_q + 1'b1;
          end
        end
        StateSeedFirst: begin
          next_level = LevelWidth'(finest) + 1'b1;
          if (last_level == LevelWidth'(finest)) begin
            state_q <= StateRaw;
            next_level = LevelWidth'(finest);
          end else begin
            state_q <= StateSeed;
          end
        end
        StateSeed: begin
          state_q <= StateSeedAdd;
        end
        StateSeedAdd: begin
          seed_offset_q[level_q] <= {total_pages_q, PageBits'(0)};
          total_pages_q          <= page_sum;
          if (level_q != last_level) begin
            state_q <= StateSeed;
            next_level = level_q + 1'b1;
          end else begin
            state_q <= StateRaw;
            next_level = LevelWidth'(finest);
          end
        end
        StateRaw: begin
          state_q      <= StateRawAdd;
          raw_offset_q <= {total_pages_q, PageBits'(0)};
        end
        StateRawAdd: begin
          state_q           <= StateDispRow;
          raw_conf_offset_q <= {page_sum, PageBits'(0)};
          if (out_kind == OutSeed) next_level = level;
        end
        StateDispRow: begin
          state_q <= StateDispLow;
          base_q  <= disp_base;
        end
        StateDispLow, StateConfLow: begin
          state_q <= (state_q == StateDispLow) ? StateDispHigh : StateConfHigh;
          low_sum_q <= (RowSplit + 2)'(base_q[RowSplit-1:0]) + (RowSplit + 2)'(product_q[RowSplit-1:0])
                     + (RowSplit + 2)'(scratch_addend[RowSplit-1:0]);
        end
        StateDispHigh: begin
          state_q  <= StateConfLow;
          disp_row <= {row_high, low_sum_q[RowSplit-1:0]};
          base_q   <= conf_base;
        end
        StateConfHigh: begin
          state_q  <= StateDone;
          conf_row <= {row_high, low_sum_q[RowSplit-1:0]};
        end
        default: begin
          state_q <= StateIdle;
        end
      endcase
    end

    level_q      <= next_level;
    level_wait_q <= rst_n && (next_level != level_q);
  end

  // The offsets are complete once the raw maps are placed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cached_q <= 1'b0;
    end else if (flush || (start && !cache_hit && out_kind != OutMaps)) begin
      cached_q <= 1'b0;
    end else if (state_q == StateRawAdd && !busy) begin
      cached_q <= 1'b1;
      key_q    <= key;
    end
  end

  // ---------------------------------------------------------------------------
  // Map bases and strides
  // ---------------------------------------------------------------------------
  addr_t seed_offset;

  always_comb begin
    seed_offset = '0;
    for (int index = 0; index < NumLevels; index++) begin
      if (level == LevelWidth'(index)) seed_offset = seed_offset_q[index];
    end
  end

  // Rows of the scratch maps are padded to 16 bytes. The level size above is
  // that of level_q, which rests at the map's level once the offsets are known.
  // The scratch base is added with the row offset rather than here, to keep a
  // 40-bit carry chain out of the path to base_q.
  always_comb begin
    unique case (out_kind)
      OutRaw: begin
        disp_base      = raw_offset_q;
        disp_stride    = StrideWidth'(pad_row(addr_t'(level_width) << 1));
        conf_base      = raw_conf_offset_q;
        conf_stride    = StrideWidth'(pad_row(addr_t'(level_width)));
        scratch_addend = scratch_base;
      end
      OutSeed: begin
        disp_base      = seed_offset;
        disp_stride    = StrideWidth'(pad_row(addr_t'(level_width)));
        conf_base      = disp_base;
        conf_stride    = disp_stride;
        scratch_addend = scratch_base;
      end
      default: begin
        disp_base      = map_disp_base;
        disp_stride    = map_disp_stride;
        conf_base      = map_conf_base;
        conf_stride    = map_conf_stride;
        scratch_addend = '0;
      end
    endcase
  end

  assign ready = (state_q == StateDone);

endmodule
