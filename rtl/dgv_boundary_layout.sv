// =============================================================================
// dgv_boundary_layout.sv
// Scratch region bases and tile side addresses
// =============================================================================

// The region bases depend only on job fields, so they are worked out once per
// job and kept until a tile comes with other fields. Each tile then takes
// eight passes through a short multiply pipeline, one per import and export
// side, whether or not the side is used.
module dgv_boundary_layout
  import dgv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic      start,
    input tile_cmd_t cmd,
    input job_desc_t desc,

    output logic                 ready,
    output logic  [         4:0] record_beats,
    output addr_t [NumEdges-1:0] import_addr,
    output addr_t [NumEdges-1:0] export_addr,
    output addr_t                seed_addr
);

  localparam int CountBits = 9;
  localparam int DivWidth = 13;
  localparam int OffsetWidth = 40;
  localparam int PageBits = 12;
  localparam int RowAlignBits = 4;
  localparam int BeatBits = 4;
  localparam int Passes = 2 * NumEdges;
  localparam int PassWidth = $clog2(Passes);
  localparam int LineWidth = 17;
  localparam int LengthWidth = 17;
  localparam int LengthSplit = 9;
  localparam int LinesWidth = 14;
  localparam int VerticalLengthWidth = 11;
  localparam int PartialWidth = LinesWidth + LengthSplit;
  localparam int KeyWidth     = XWidth + YWidth + 2 + LevelWidth + 1 + DispCntWidth
                              + NumLevels * XWidth + OverlapWidth + AddrWidth;

  typedef enum logic [4:0] {
    StateIdle,
    StateLevel,
    StateTerms,
    StateCountX,
    StateCountY,
    StateProducts,
    StateScale,
    StateSizes,
    StateHorizontalSize,
    StatePlaceVertical0,
    StatePlaceHorizontal0,
    StatePlaceVertical1,
    StatePlaceHorizontal1,
    StateSeedFirst,
    StateSeedOperands,
    StateSeedSize,
    StateSeedRound,
    StateSeedPlace,
    StateSides,
    StateDone
  } state_e;

  function automatic logic [OffsetWidth-1:0] round_page(logic [OffsetWidth-1:0] bytes);
    return (bytes + OffsetWidth'((1 << PageBits) - 1)) & ~OffsetWidth'((1 << PageBits) - 1);
  endfunction

  state_e                  state_q;
  logic                    sides_done;

  // ---------------------------------------------------------------------------
  // Job fields
  // ---------------------------------------------------------------------------
  logic   [LevelWidth-1:0] finest;
  logic   [LevelWidth-1:0] coarsest;
  logic   [  KeyWidth-1:0] key;
  logic   [  KeyWidth-1:0] key_q;
  logic                    cached_q;
  logic                    cache_hit;

  assign finest   = LevelWidth'(desc.half_res);
  assign coarsest = finest + ((desc.algorithm == AlgoHierarchical) ? desc.levels - 1'b1 : '0);
  logic [4:0] record_beats_q;

  assign record_beats = record_beats_q;

  assign key = {
    desc.width,
    desc.height,
    desc.algorithm,
    desc.levels,
    desc.half_res,
    desc.disp_range,
    desc.tile_width,
    desc.overlap,
    desc.scratch_base
  };
  assign cache_hit = cached_q && (key_q == key);

  // ---------------------------------------------------------------------------
  // Level geometry
  // ---------------------------------------------------------------------------
  logic [LevelWidth-1:0] level_q;
  logic [    XWidth-1:0] level_width;
  logic [    YWidth-1:0] level_height;
  logic [    XWidth-1:0] tile_width;
  logic [    XWidth-1:0] tile_height;
  logic [           2:0] height_shift;

  function automatic logic [2:0] tile_height_shift(logic [LevelWidth-1:0] level);
    unique case (level)
      3'd0, 3'd1: return 3'd6;
      3'd2:       return 3'd5;
      3'd3:       return 3'd4;
      default:    return 3'd3;
    endcase
  endfunction

  always_comb begin
    logic [XWidth:0] width_round;
    logic [YWidth:0] height_round;
    width_round  = {1'b0, desc.width} + (XWidth + 1)'((1 << level_q) - 1);
    height_round = {1'b0, desc.height} + (YWidth + 1)'((1 << level_q) - 1);
    level_width  = XWidth'(width_round >> level_q);
    level_height = YWidth'(height_round >> level_q);
    tile_width   = '0;
    for (int index = 0; index < NumLevels; index++) begin
      if (level_q == LevelWidth'(index)) tile_width = desc.tile_width[index];
    end
    height_shift = tile_height_shift(level_q);
    tile_height  = XWidth'(1) << height_shift;
  end

  // ---------------------------------------------------------------------------
  // Tile counts
  // ---------------------------------------------------------------------------
  // 1 if the level fits one tile, else ceil((S - OV) / (Z - OV))
  logic                div_start;
  logic                div_busy;
  logic                unused_div_done;
  logic [DivWidth-1:0] div_dividend;
  logic [DivWidth-1:0] div_divisor;
  logic [DivWidth-1:0] quotient;
  logic [DivWidth-1:0] unused_remainder;
  logic                launched_q;

  // The level's sizes and then the divider operands are registered, one
  // cycle each, to keep the level_q shifters and the operand sums in separate
  // cycles. Every level's counts begin with StateLevel and StateTerms, the
  // cycles in which the two registers take the new level.
  typedef struct packed {
    logic [XWidth-1:0] width;
    logic [YWidth-1:0] height;
    logic [XWidth-1:0] tile_width;
    logic [XWidth-1:0] tile_height;
  } level_size_t;

  typedef struct packed {
    logic                fits_x;
    logic                fits_y;
    logic [DivWidth-1:0] dividend_x;
    logic [DivWidth-1:0] dividend_y;
    logic [DivWidth-1:0] pitch_x;
    logic [DivWidth-1:0] pitch_y;
  } count_terms_t;

  level_size_t  level_size_q;
  count_terms_t count_terms;
  count_terms_t count_terms_q;

  always_ff @(posedge clk) begin
    level_size_q <= '{
        width: level_width,
        height: level_height,
        tile_width: tile_width,
        tile_height: tile_height
    };
  end

  always_comb begin
    count_terms.fits_x = level_size_q.width <= level_size_q.tile_width;
    count_terms.fits_y = XWidth'(level_size_q.height) <= level_size_q.tile_height;
    count_terms.pitch_x = DivWidth'(level_size_q.tile_width) - DivWidth'(desc.overlap);
    count_terms.pitch_y = DivWidth'(level_size_q.tile_height) - DivWidth'(desc.overlap);
    count_terms.dividend_x = DivWidth'(level_size_q.width) - DivWidth'(desc.overlap)
                           + count_terms.pitch_x - 1'b1;
    count_terms.dividend_y = DivWidth'(level_size_q.height) - DivWidth'(desc.overlap)
                           + count_terms.pitch_y - 1'b1;
  end

  always_ff @(posedge clk) begin
    count_terms_q <= count_terms;
  end

  always_comb begin
    div_start    = 1'b0;
    div_dividend = count_terms_q.dividend_x;
    div_divisor  = count_terms_q.pitch_x;
    if (state_q == StateCountX) begin
      div_start = !count_terms_q.fits_x && !launched_q;
    end else if (state_q == StateCountY) begin
      div_start    = !count_terms_q.fits_y && !launched_q;
      div_dividend = count_terms_q.dividend_y;
      div_divisor  = count_terms_q.pitch_y;
    end
  end

  dgv_div_iter #(
      .Width(DivWidth)
  ) u_divider (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .start    (div_start),
      .dividend (div_dividend),
      .divisor  (div_divisor),
      .busy     (div_busy),
      .done     (unused_div_done),
      .quotient (quotient),
      .remainder(unused_remainder)
  );

  // ---------------------------------------------------------------------------
  // Region sizes and bases
  // ---------------------------------------------------------------------------
  // Region bases per level, parity and border kind, and offsets within scratch.
  // Every level code has an entry, so no level read can pass the end.
  localparam int LevelSlots = 1 << LevelWidth;

  logic [         LevelSlots-1:0][  CountBits-1:0]                  tiles_x_q;
  logic [         LevelSlots-1:0][  CountBits-1:0]                  tiles_y_q;
  logic [         LevelSlots-1:0][            1:0][OffsetWidth-1:0] vertical_base_q;
  logic [         LevelSlots-1:0][            1:0][OffsetWidth-1:0] horizontal_base_q;
  logic [         LevelSlots-1:0][OffsetWidth-1:0]                  seed_base_q;
  logic [        OffsetWidth-1:0]                                   next_base_q;
  logic [          CountBits-1:0]                                   count_x_q;
  logic [          CountBits-1:0]                                   count_y_q;
  logic [         LinesWidth-1:0]                                   vertical_lines_q;
  logic [         LinesWidth-1:0]                                   horizontal_lines_q;
  logic [         LevelSlots-1:0][            1:0][LengthWidth-1:0] length_beats_q;
  logic [VerticalLengthWidth-1:0]                                   vertical_length_q;
  logic [        LengthWidth-1:0]                                   horizontal_length_q;

  logic [       PartialWidth-1:0]                                   horizontal_low_q;
  logic [       PartialWidth-1:0]                                   horizontal_high_q;
  logic [        OffsetWidth-1:0]                                   vertical_size_q;
  logic [        OffsetWidth-1:0]                                   horizontal_size_q;
  logic [        OffsetWidth-1:0]                                   seed_size_q;
  logic [        OffsetWidth-1:0]                                   addend_q;
  logic [             XWidth-1:0]                                   tile_width_q;
  logic [             XWidth-1:0]                                   seed_row_bytes_q;
  logic [             YWidth-1:0]                                   seed_rows_q;
  logic [             XWidth-1:0]                                   seed_row_bytes;

  assign seed_row_bytes = (level_width + XWidth'((1 << RowAlignBits) - 1))
                        & ~XWidth'((1 << RowAlignBits) - 1);

  // The sizes of one level are formed over four states, one multiply each
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state_q <= StateIdle;
    end else begin
      unique case (state_q)
        StateIdle, StateDone: begin
          if (start) begin
            record_beats_q <= 5'(({1'b0, desc.disp_range} + 9'd8) >> 3);
            if (cache_hit) begin
              state_q <= StateSides;
            end else begin
              state_q     <= StateLevel;
              level_q     <= coarsest;
              next_base_q <= desc.scratch_base;
            end
          end
        end
        StateLevel: begin
          state_q <= StateTerms;
        end
        StateTerms: begin
          state_q <= StateCountX;
        end
        StateCountX: begin
          if (count_terms_q.fits_x || (launched_q && !div_busy)) begin
            state_q   <= StateCountY;
            count_x_q <= count_terms_q.fits_x ? CountBits'(1) : CountBits'(quotient);
          end
        end
        StateCountY: begin
          if (count_terms_q.fits_y || (launched_q && !div_busy)) begin
            state_q   <= StateProducts;
            count_y_q <= count_terms_q.fits_y ? CountBits'(1) : CountBits'(quotient);
          end
        end
        StateProducts: begin
          state_q            <= StateScale;
          tiles_x_q[level_q] <= count_x_q;
          tiles_y_q[level_q] <= count_y_q;
          tile_width_q       <= tile_width;
          vertical_lines_q   <= LinesWidth'(LinesWidth'(count_x_q - 1'b1) * count_y_q);
          horizontal_lines_q <= LinesWidth'(LinesWidth'(count_y_q - 1'b1) * count_x_q);
        end
        StateScale: begin
          state_q                    <= StateSizes;
          // Beats of a border's records, H(l) or TW(l) of them
          length_beats_q[level_q][0] <= LengthWidth'(record_beats_q) << height_shift;
          length_beats_q[level_q][1] <= LengthWidth'(tile_width_q * record_beats_q);
          vertical_length_q          <= VerticalLengthWidth'(record_beats_q) << height_shift;
          horizontal_length_q        <= LengthWidth'(tile_width_q * record_beats_q);
        end
        StateSizes: begin
          state_q <= StateHorizontalSize;
          // Two directions of 16-byte beats; the horizontal product is split in
          // two halves that are added in the next state
          vertical_size_q <= OffsetWidth'(vertical_lines_q * vertical_length_q) << (1 + BeatBits);
          horizontal_low_q <= PartialWidth'(horizontal_lines_q * horizontal_length_q[LengthSplit-1:0]);
          horizontal_high_q <= PartialWidth'(horizontal_lines_q
                                             * horizontal_length_q[LengthWidth-1:LengthSplit]);
        end
        StateHorizontalSize: begin
          state_q <= StatePlaceVertical0;
          addend_q <= round_page(vertical_size_q);
          horizontal_size_q <= (OffsetWidth'(horizontal_low_q) + (OffsetWidth'(horizontal_high_q)
                                << LengthSplit)) << (1 + BeatBits);
        end
        StatePlaceVertical0: begin
          state_q                     <= StatePlaceHorizontal0;
          vertical_base_q[level_q][0] <= next_base_q;
          next_base_q                 <= next_base_q + addend_q;
          addend_q                    <= round_page(horizontal_size_q);
        end
        StatePlaceHorizontal0: begin
          state_q                       <= StatePlaceVertical1;
          horizontal_base_q[level_q][0] <= next_base_q;
          next_base_q                   <= next_base_q + addend_q;
          addend_q                      <= round_page(vertical_size_q);
        end
        StatePlaceVertical1: begin
          state_q                     <= StatePlaceHorizontal1;
          vertical_base_q[level_q][1] <= next_base_q;
          next_base_q                 <= next_base_q + addend_q;
          addend_q                    <= round_page(horizontal_size_q);
        end
        StatePlaceHorizontal1: begin
          horizontal_base_q[level_q][1] <= next_base_q;
          next_base_q                   <= next_base_q + addend_q;
          if (level_q == finest) begin
            state_q <= StateSeedFirst;
          end else begin
            state_q <= StateLevel;
            level_q <= level_q - 1'b1;
          end
        end
        StateSeedFirst: begin
          level_q <= finest + 1'b1;
          state_q <= (coarsest == finest) ? StateSides : StateSeedOperands;
        end
        StateSeedOperands: begin
          state_q          <= StateSeedSize;
          seed_row_bytes_q <= seed_row_bytes;
          seed_rows_q      <= level_height;
        end
        StateSeedSize: begin
          state_q     <= StateSeedRound;
          seed_size_q <= OffsetWidth'(seed_row_bytes_q * seed_rows_q);
        end
        StateSeedRound: begin
          state_q  <= StateSeedPlace;
          addend_q <= round_page(seed_size_q);
        end
        StateSeedPlace: begin
          seed_base_q[level_q] <= next_base_q;
          next_base_q          <= next_base_q + addend_q;
          if (level_q == coarsest) begin
            state_q <= StateSides;
          end else begin
            state_q <= StateSeedOperands;
            level_q <= level_q + 1'b1;
          end
        end
        StateSides: begin
          if (sides_done) state_q <= StateDone;
        end
        default: begin
          state_q <= StateIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      launched_q <= 1'b0;
    end else if (div_start) begin
      launched_q <= 1'b1;
    end else if (launched_q && !div_busy) begin
      launched_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      cached_q <= 1'b0;
    end else if (start && !cache_hit) begin
      cached_q <= 1'b0;
    end else if (state_q == StateSides) begin
      cached_q <= 1'b1;
      key_q    <= key;
    end
  end

  // ---------------------------------------------------------------------------
  // Side addresses of the tile
  // ---------------------------------------------------------------------------
  // Record ((b * count + i) * 2 + direction) * length of the border kind,
  // passes 0 to 3 for the imports of N, E, S, W and 4 to 7 for the exports.
  // Exports go to parity outer_iter mod 2 and imports come from the other one.
  tile_cmd_t               cmd_q;
  logic      [PassWidth:0] pass_q;
  logic                    issue_valid;
  edge_e                   issue_edge;
  logic                    issue_export;
  logic                    issue_vertical;
  logic                    issue_parity;
  logic                    issue_direction;

  always_ff @(posedge clk) begin
    if (start) cmd_q <= cmd;
  end

  assign issue_valid     = (state_q == StateSides) && !pass_q[PassWidth];
  assign issue_edge      = edge_e'(pass_q[1:0]);
  assign issue_export    = pass_q[PassWidth-1];
  assign issue_vertical  = (issue_edge == EdgeEast) || (issue_edge == EdgeWest);
  assign issue_parity    = cmd_q.outer_iter[0] ^ !issue_export;
  // Imports across E and S run towards decreasing coordinates, exports across
  // them the other way
  assign issue_direction = ((issue_edge == EdgeEast) || (issue_edge == EdgeSouth)) ^ issue_export;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || state_q != StateSides) begin
      pass_q <= '0;
    end else if (issue_valid) begin
      pass_q <= pass_q + 1'b1;
    end
  end

  // Stage 1: border, tile along it and region
  logic                    line_valid_q;
  logic  [  PassWidth-1:0] line_pass_q;
  logic  [  CountBits-1:0] line_border_q;
  logic  [  CountBits-1:0] line_count_q;
  logic  [     XWidth-1:0] line_index_q;
  logic                    line_direction_q;
  logic  [LengthWidth-1:0] line_length_q;
  addr_t                   line_base_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      line_valid_q <= 1'b0;
    end else begin
      line_valid_q <= issue_valid;
    end
  end

  always_ff @(posedge clk) begin
    logic [LevelWidth-1:0] level;
    level = cmd_q.level;
    line_pass_q      <= pass_q[PassWidth-1:0];
    line_direction_q <= issue_direction;
    unique case (issue_edge)
      EdgeNorth: line_border_q <= CountBits'(cmd_q.tile_row) - 1'b1;
      EdgeSouth: line_border_q <= CountBits'(cmd_q.tile_row);
      EdgeEast:  line_border_q <= CountBits'(cmd_q.tile_col);
      default:   line_border_q <= CountBits'(cmd_q.tile_col) - 1'b1;
    endcase
    if (issue_vertical) begin
      line_count_q  <= tiles_y_q[level];
      line_index_q  <= XWidth'(cmd_q.tile_row);
      line_length_q <= length_beats_q[level][0];
      line_base_q   <= vertical_base_q[level][issue_parity];
    end else begin
      line_count_q  <= tiles_x_q[level];
      line_index_q  <= cmd_q.tile_col;
      line_length_q <= length_beats_q[level][1];
      line_base_q   <= horizontal_base_q[level][issue_parity];
    end
  end

  // Stage 2: line index with direction
  logic                    record_valid_q;
  logic  [  PassWidth-1:0] record_pass_q;
  logic  [  LineWidth-1:0] record_line_q;
  logic  [LengthWidth-1:0] record_length_q;
  addr_t                   record_base_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      record_valid_q <= 1'b0;
    end else begin
      record_valid_q <= line_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    logic [LineWidth-2:0] line;
    line = (LineWidth - 1)'(line_border_q * line_count_q) + (LineWidth - 1)'(line_index_q);
    record_pass_q   <= line_pass_q;
    record_line_q   <= {line, line_direction_q};
    record_length_q <= line_length_q;
    record_base_q   <= line_base_q;
  end

  // Stage 3: record beats in two halves
  logic                     beat_valid_q;
  logic  [   PassWidth-1:0] beat_pass_q;
  logic  [PartialWidth-1:0] beat_low_q;
  logic  [PartialWidth-1:0] beat_high_q;
  addr_t                    beat_base_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= record_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    beat_pass_q <= record_pass_q;
    beat_low_q  <= PartialWidth'(record_line_q * record_length_q[LengthSplit-1:0]);
    beat_high_q <= PartialWidth'(record_line_q * record_length_q[LengthWidth-1:LengthSplit]);
    beat_base_q <= record_base_q;
  end

  // Stage 4: low address half
  // The base and both beat partials are summed in one step, low half here and
  // high half in stage 5, to avoid a full-width carry chain in either stage.
  localparam int AddrSplit = 20;
  localparam int HighWidth = AddrWidth - AddrSplit;

  logic                 offset_valid_q;
  logic [PassWidth-1:0] offset_pass_q;
  logic [AddrSplit-1:0] offset_low_q;
  logic [          1:0] offset_carry_q;
  logic [HighWidth-1:0] offset_beats_q;
  logic [HighWidth-1:0] offset_base_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      offset_valid_q <= 1'b0;
    end else begin
      offset_valid_q <= beat_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    addr_t                 low_bytes;
    addr_t                 high_bytes;
    logic  [AddrSplit+1:0] low_sum;
    low_bytes = addr_t'(beat_low_q) << BeatBits;
    high_bytes = addr_t'(beat_high_q) << (LengthSplit + BeatBits);
    low_sum    = (AddrSplit + 2)'(beat_base_q[AddrSplit-1:0])
               + (AddrSplit + 2)'(low_bytes[AddrSplit-1:0])
               + (AddrSplit + 2)'(high_bytes[AddrSplit-1:0]);
    offset_pass_q  <= beat_pass_q;
    offset_low_q   <= low_sum[AddrSplit-1:0];
    offset_carry_q <= low_sum[AddrSplit+1:AddrSplit];
    offset_beats_q <= low_bytes[AddrWidth-1:AddrSplit] + high_bytes[AddrWidth-1:AddrSplit];
    offset_base_q  <= beat_base_q[AddrWidth-1:AddrSplit];
  end

  // Stage 5: address
  addr_t side_addr;

  assign side_addr  = {offset_base_q + offset_beats_q + HighWidth'(offset_carry_q), offset_low_q};
  assign sides_done = offset_valid_q && (offset_pass_q == PassWidth'(Passes - 1));

  always_ff @(posedge clk) begin
    if (offset_valid_q) begin
      if (offset_pass_q[PassWidth-1]) begin
        export_addr[offset_pass_q[1:0]] <= side_addr;
      end else begin
        import_addr[offset_pass_q[1:0]] <= side_addr;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Seed map of the parent level
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (state_q == StateSides) begin
      seed_addr <= seed_base_q[cmd_q.level+1'b1];
    end
  end

  assign ready = (state_q == StateDone);

  logic unused_inputs;
  assign unused_inputs = ^{unused_remainder, unused_div_done, quotient[DivWidth-1:CountBits], desc, cmd_q};

endmodule
