// =============================================================================
// dgv_regs_check.sv  Descriptor check and scratch size
// =============================================================================

// The queue reasons (QUEUE_FULL, ABORTING) are left to the register block.
// The scratch size is summed in 4 KB pages, so every region is rounded up
// as it is added and the total compares against scratch_size[31:12].
module dgv_regs_check
  import dgv_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      start,
    input  job_desc_t desc,
    output logic      done,
    output reason_e   reason
);

  localparam int DivWidth = XWidth + 1;

  // Every product operand of a descriptor that passes the earlier checks stays
  // below 2^18. A wider one sets overflow, which rejects the job with SCRATCH.
  localparam int MulAWidth = 20;
  localparam int MulBWidth = XWidth;
  localparam int MulPWidth = MulAWidth + MulBWidth;
  localparam int PageWidth = 30;
  localparam int PageShift = 12;
  localparam int RecordUnits = 5;
  localparam int LevelIndexWidth = $clog2(NumLevels);

  typedef enum logic [4:0] {
    StateIdle,
    StateStatic,
    StateEncode,
    StateLevel,
    StateDivide,
    StateMulCounts,
    StateMulWidth,
    StateWaitCounts,
    StateMulVertical,
    StateMulHorizontal,
    StateWaitVertical,
    StateAddVertical,
    StateMulRecords,
    StateWaitRecords,
    StateWaitHorizontal,
    StateAddHorizontal,
    StateSeed,
    StateSeedWait,
    StateSeedSum,
    StateAddSeed,
    StateRawDisp,
    StateRawConf,
    StateRawWait,
    StateAddRawDisp,
    StateAddRawConf,
    StateTotal,
    StateCompare,
    StateDone
  } state_e;

  state_e                              state;

  // ---------------------------------------------------------------------------
  // Level geometry
  // ---------------------------------------------------------------------------
  logic                                finest;
  logic   [LevelWidth-1:0]             job_levels;
  logic                                exchange;
  logic                                post_pass;
  logic   [ NumLevels-1:0]             level_run;
  logic   [ NumLevels-1:0]             level_seeded;
  logic   [ NumLevels-1:0][XWidth-1:0] level_width;
  logic   [ NumLevels-1:0][YWidth-1:0] level_height;

  assign finest     = desc.half_res;
  assign job_levels = (desc.algorithm == AlgoHierarchical) ? desc.levels : LevelWidth'(1);
  assign exchange   = (desc.algorithm == AlgoTile) || (desc.algorithm == AlgoHierarchical);
  assign post_pass  = desc.half_res || desc.median_en || (desc.uniq_thresh != '0);

  for (genvar level = 0; level < NumLevels; level++) begin : g_level
    logic [XWidth:0] width_round;
    logic [YWidth:0] height_round;

    assign width_round = {1'b0, desc.width} + (XWidth + 1)'((1 << level) - 1);
    assign height_round = {1'b0, desc.height} + (YWidth + 1)'((1 << level) - 1);
    assign level_width[level] = XWidth'(width_round >> level);
    assign level_height[level] = YWidth'(height_round >> level);

    assign level_run[level] = (level >= int'(finest))
        && ((LevelWidth + 1)'(level) < (LevelWidth + 1)'(finest) + (LevelWidth + 1)'(job_levels));
    assign level_seeded[level] = (desc.algorithm == AlgoHierarchical) && level_run[level]
        && (level > int'(finest));
  end

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  logic [XWidth:0] width_twice;
  logic [IterWidth+DispCntWidth-1:0] iter_disp;
  logic [NumLevels-1:0] level_small;
  logic [NumLevels-1:0] level_outer_zero;
  logic [NumLevels-1:0] level_tile_bad;
  logic [NumLevels-1:0] level_overlap_bad;
  logic [ReasonScratch:ReasonAlgorithm] fail;
  logic [ReasonScratch:ReasonAlgorithm] fail_q;

  assign width_twice = {desc.width, 1'b0};
  assign iter_disp   = desc.iterations * desc.disp_range;

  for (genvar level = 0; level < NumLevels; level++) begin : g_level_check
    logic [XWidth-1:0] tile_width;
    logic [XWidth-1:0] overlap_twice;

    assign tile_width = desc.tile_width[level];
    assign overlap_twice = XWidth'({desc.overlap, 1'b0});

    assign level_small[level] = level_run[level]
        && ((level_width[level] < XWidth'(MinLevelWidth))
            || (level_height[level] < YWidth'(MinLevelHeight)));
    assign level_outer_zero[level] = level_run[level] && (desc.outer[level] == '0);
    assign level_tile_bad[level] = level_run[level]
        && (tile_width[0] || (tile_width < XWidth'(MinTileWidth))
            || ({1'b0, tile_width} > (XWidth + 1)'(MaxTileWidth)));
    assign level_overlap_bad[level] = level_run[level]
        && (((OverlapWidth + 1)'(desc.overlap) >= (OverlapWidth + 1)'(TileHeight[level] / 2))
            || (overlap_twice >= tile_width));
  end

  always_comb begin
    fail = '0;
    fail[ReasonAlgorithm] = (desc.algorithm == algo_e'(2'd3));
    fail[ReasonFrameSize] = (desc.width < XWidth'(MinWidth))
        || ({1'b0, desc.width} > (XWidth + 1)'(MaxWidth))
        || (desc.height < YWidth'(MinHeight)) || (desc.height > YWidth'(MaxHeight));
    fail[ReasonRangeL] = (desc.disp_range < DispCntWidth'(MinDisp))
        || (desc.disp_range > DispCntWidth'(MaxDisp));
    fail[ReasonIterT] = desc.iterations[0] || (desc.iterations < IterWidth'(MinIter))
        || (desc.iterations > IterWidth'(MaxIter));
    fail[ReasonTlProduct] = (iter_disp > (IterWidth + DispCntWidth)'(MaxIterDisp));
    fail[ReasonCensus] = (desc.census == census_e'(2'd3));
    fail[ReasonLevels] = ((desc.algorithm == AlgoHierarchical)
        && ((desc.levels == '0) || (desc.levels > LevelWidth'(MaxJobLevels))))
        || (level_small != '0);
    fail[ReasonOuter] = exchange && (level_outer_zero != '0);
    fail[ReasonTileWidth] = (level_tile_bad != '0);
    fail[ReasonOverlap] = desc.overlap[0] || (level_overlap_bad != '0);
    fail[ReasonAlign] = (desc.left_base[3:0] != '0) || (desc.right_base[3:0] != '0)
        || (desc.disp_base[3:0] != '0) || (desc.conf_base[3:0] != '0)
        || (desc.scratch_base[11:0] != '0) || (desc.img_stride[3:0] != '0)
        || (desc.disp_stride[3:0] != '0) || (desc.conf_stride[3:0] != '0)
        || (desc.img_stride < StrideWidth'(desc.width))
        || (desc.disp_stride < StrideWidth'(width_twice))
        || (desc.conf_stride < StrideWidth'(desc.width));
  end

  // ---------------------------------------------------------------------------
  // Scratch datapath
  // ---------------------------------------------------------------------------
  logic [LevelIndexWidth-1:0] level_index;
  logic [XWidth-1:0] size_x;
  logic [YWidth-1:0] size_y;
  logic [XWidth-1:0] tile_x;
  logic [RowWidth:0] tile_y;
  logic [XWidth-1:0] pitch_x;
  logic [RowWidth:0] pitch_y;
  logic [DivWidth-1:0] dividend_x;
  logic [DivWidth-1:0] dividend_y;
  logic divide_start;
  logic divide_done;
  logic divide_y_done;
  logic divide_x_busy;
  logic divide_y_busy;
  logic [DivWidth-1:0] quotient_x;
  logic [DivWidth-1:0] quotient_y;
  logic [DivWidth-1:0] remainder_x;
  logic [DivWidth-1:0] remainder_y;
  logic [XWidth-1:0] count_x;
  logic [YWidth-1:0] count_y;
  logic [RecordUnits-1:0] record_units;
  logic [MulAWidth-1:0] mul_a;
  logic [MulBWidth-1:0] mul_b;
  logic [MulPWidth-1:0] mul_p;
  logic [MulPWidth-1:0] next_a;
  logic [MulBWidth-1:0] next_b;
  logic mul_load;
  logic [3:0] region_shift;
  logic [MulPWidth-1:0] region_floor;
  logic region_partial;
  logic [PageWidth-1:0] pages;
  logic add_pages;
  logic add_twice;
  logic [PageWidth-1:0] add_value;
  logic add_carry;
  logic overflow;
  logic [2:0] vertical_shift;
  logic unused_divide;
  logic unused_desc;

  // Vertical line bytes are records * 32 * H_l, so pages are records >> (7 - log2 H_l)
  localparam int VerticalShift[NumLevels] = '{1, 1, 2, 3, 4};

  // Fields of the level in level_index, selected by a loop so that no read
  // passes the end of the five-level arrays
  logic index_run;
  logic index_seeded;

  always_comb begin
    size_x         = '0;
    size_y         = '0;
    tile_x         = '0;
    tile_y         = '0;
    vertical_shift = '0;
    index_run      = 1'b0;
    index_seeded   = 1'b0;
    for (int level = 0; level < NumLevels; level++) begin
      if (level_index == LevelIndexWidth'(level)) begin
        size_x         = level_width[level];
        size_y         = level_height[level];
        tile_x         = desc.tile_width[level];
        tile_y         = (RowWidth + 1)'(TileHeight[level]);
        vertical_shift = 3'(VerticalShift[level]);
        index_run      = level_run[level];
        index_seeded   = level_seeded[level];
      end
    end
  end

  assign pitch_x = tile_x - XWidth'(desc.overlap);
  assign pitch_y = tile_y - (RowWidth + 1)'(desc.overlap);

  // Tile count ceil((S - OV) / (Z - OV)) as floor((S + Z - 2 OV - 1) / (Z - OV))
  assign dividend_x = DivWidth'(size_x) + DivWidth'(pitch_x) - DivWidth'(desc.overlap)
      - DivWidth'(1);
  assign dividend_y = DivWidth'(size_y) + DivWidth'(pitch_y) - DivWidth'(desc.overlap)
      - DivWidth'(1);

  // R = 16 * ceil((L + 1) / 8) bytes per boundary record
  assign record_units = RecordUnits'((DispCntWidth + 1)'(desc.disp_range) + 9'd8 >> 3);

  dgv_div_iter #(
      .Width(DivWidth)
  ) u_divide_x (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (divide_start),
      .dividend (dividend_x),
      .divisor  (DivWidth'(pitch_x)),
      .busy     (divide_x_busy),
      .done     (divide_done),
      .quotient (quotient_x),
      .remainder(remainder_x)
  );

  dgv_div_iter #(
      .Width(DivWidth)
  ) u_divide_y (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (divide_start),
      .dividend (dividend_y),
      .divisor  (DivWidth'(pitch_y)),
      .busy     (divide_y_busy),
      .done     (divide_y_done),
      .quotient (quotient_y),
      .remainder(remainder_y)
  );

  assign divide_start = (state == StateLevel) && index_run && exchange;
  assign unused_desc   = ^{desc.job_id, desc.w_census, desc.w_ad, desc.ad_thresh, desc.slope,
                           desc.trunc, desc.conf_scale, desc.spatial_lut, desc.range_lut,
                           region_floor[MulPWidth-1:PageWidth]};
  assign unused_divide = ^{divide_y_done, divide_x_busy, divide_y_busy, remainder_x, remainder_y,
                           quotient_x[DivWidth-1], quotient_y[DivWidth-1:YWidth]};

  // Operands of the next product and the pages it adds
  always_comb begin
    mul_load     = 1'b1;
    next_a       = '0;
    next_b       = '0;
    region_shift = '0;
    add_pages    = 1'b0;
    add_twice    = 1'b0;
    unique case (state)
      StateMulCounts: begin
        next_a = MulPWidth'(count_x - XWidth'(1));
        next_b = MulBWidth'(count_y);
      end
      StateMulWidth: begin
        next_a = MulPWidth'(tile_x);
        next_b = MulBWidth'(count_x);
      end
      StateMulVertical, StateMulHorizontal: begin
        next_a = mul_p;
        next_b = (state == StateMulVertical) ? MulBWidth'(record_units)
            : MulBWidth'(count_y - YWidth'(1));
      end
      StateMulRecords: begin
        next_a = mul_p;
        next_b = MulBWidth'(record_units);
      end
      StateSeed: begin
        next_a = MulPWidth'((MulPWidth'(size_x) + MulPWidth'(15)) >> 4);
        next_b = MulBWidth'(size_y);
      end
      StateRawDisp: begin
        next_a = MulPWidth'((MulPWidth'(size_x) + MulPWidth'(7)) >> 3);
        next_b = MulBWidth'(size_y);
      end
      StateRawConf: begin
        next_a = MulPWidth'((MulPWidth'(size_x) + MulPWidth'(15)) >> 4);
        next_b = MulBWidth'(size_y);
      end
      default: mul_load = 1'b0;
    endcase

    // Horizontal lines are records * 32 bytes, maps are 16-byte row units * rows
    unique case (state)
      StateAddVertical: begin
        region_shift = 4'(vertical_shift);
        add_pages    = 1'b1;
        add_twice    = 1'b1;
      end
      StateAddHorizontal: begin
        region_shift = 4'(PageShift - 5);
        add_pages    = 1'b1;
        add_twice    = 1'b1;
      end
      StateAddSeed, StateAddRawDisp, StateAddRawConf: begin
        region_shift = 4'(PageShift - 4);
        add_pages    = 1'b1;
      end
      default: ;
    endcase
  end

  // Pages of a region are rounded up as floor(P / 2^s) plus a carry into the
  // total, so no adder sits between the product and add_value. A doubled
  // region carries its rounding bit both in bit 0 and as the carry.
  assign region_floor   = mul_p >> region_shift;
  assign region_partial = (mul_p & ~({MulPWidth{1'b1}} << region_shift)) != '0;

  // Two-stage product: both halves of B, then their sum, so a product is
  // read three cycles after its operands are loaded
  localparam int HalfWidth = MulBWidth / 2;

  logic [MulAWidth+HalfWidth-1:0] part_low;
  logic [MulAWidth+HalfWidth-1:0] part_high;

  always_ff @(posedge clk) begin
    if (mul_load) begin
      mul_a <= MulAWidth'(next_a);
      mul_b <= next_b;
    end
    part_low  <= mul_a * mul_b[HalfWidth-1:0];
    part_high <= mul_a * mul_b[MulBWidth-1:HalfWidth];
    mul_p     <= MulPWidth'(part_low) + (MulPWidth'(part_high) << HalfWidth);
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  logic [ReasonWidth-1:0] first_fail;

  always_comb begin
    first_fail = '0;
    for (int code = int'(ReasonScratch); code >= int'(ReasonAlgorithm); code--) begin
      if (fail_q[code]) begin
        first_fail = ReasonWidth'(code);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= StateIdle;
      level_index <= '0;
      fail_q      <= '0;
      reason      <= ReasonNone;
      done        <= 1'b0;
      count_x     <= '0;
      count_y     <= '0;
      pages       <= '0;
      add_value   <= '0;
      add_carry   <= 1'b0;
      overflow    <= 1'b0;
    end else begin
      done <= 1'b0;

      if (mul_load && (next_a[MulPWidth-1:MulAWidth] != '0)) begin
        overflow <= 1'b1;
      end
      // Pages of a region are added one cycle after they are formed
      add_value <= '0;
      add_carry <= 1'b0;
      if (add_pages) begin
        add_value <= add_twice ? {region_floor[PageWidth-2:0], region_partial}
            : region_floor[PageWidth-1:0];
        add_carry <= region_partial;
      end
      pages <= pages + add_value + PageWidth'(add_carry);

      unique case (state)
        StateIdle: begin
          if (start) begin
            state <= StateStatic;
          end
        end

        StateStatic: begin
          fail_q <= fail;
          state  <= StateEncode;
        end

        StateEncode: begin
          reason      <= reason_e'(first_fail);
          level_index <= '0;
          pages       <= '0;
          overflow    <= 1'b0;
          state       <= (first_fail != '0) ? StateDone : StateLevel;
        end

        // Boundary buffers of every exchanging level, both parities
        StateLevel: begin
          if (divide_start) begin
            state <= StateDivide;
          end else if (level_index == LevelIndexWidth'(NumLevels - 1)) begin
            level_index <= '0;
            state       <= StateSeed;
          end else begin
            level_index <= level_index + 1'b1;
          end
        end

        StateDivide: begin
          if (divide_done) begin
            count_x <= (size_x <= tile_x) ? XWidth'(1) : XWidth'(quotient_x);
            count_y <= (size_y <= YWidth'(tile_y)) ? YWidth'(1) : YWidth'(quotient_y);
            state   <= StateMulCounts;
          end
        end

        StateMulCounts:      state <= StateMulWidth;
        StateMulWidth:       state <= StateWaitCounts;
        StateWaitCounts:     state <= StateMulVertical;
        StateMulVertical:    state <= StateMulHorizontal;
        StateMulHorizontal:  state <= StateWaitVertical;
        StateWaitVertical:   state <= StateAddVertical;
        StateAddVertical:    state <= StateMulRecords;
        StateMulRecords:     state <= StateWaitRecords;
        StateWaitRecords:    state <= StateWaitHorizontal;
        StateWaitHorizontal: state <= StateAddHorizontal;

        StateAddHorizontal: begin
          if (level_index == LevelIndexWidth'(NumLevels - 1)) begin
            level_index <= '0;
            state       <= StateSeed;
          end else begin
            level_index <= level_index + 1'b1;
            state       <= StateLevel;
          end
        end

        // Seed maps of the levels above the finest
        StateSeed: begin
          if (index_seeded) begin
            state <= StateSeedWait;
          end else if (level_index == LevelIndexWidth'(NumLevels - 1)) begin
            level_index <= LevelIndexWidth'(finest);
            state       <= post_pass ? StateRawDisp : StateTotal;
          end else begin
            level_index <= level_index + 1'b1;
          end
        end

        StateSeedWait: state <= StateSeedSum;
        StateSeedSum:  state <= StateAddSeed;

        StateAddSeed: begin
          if (level_index == LevelIndexWidth'(NumLevels - 1)) begin
            level_index <= LevelIndexWidth'(finest);
            state       <= post_pass ? StateRawDisp : StateTotal;
          end else begin
            level_index <= level_index + 1'b1;
            state       <= StateSeed;
          end
        end

        // Raw maps of the finest level
        StateRawDisp:    state <= StateRawConf;
        StateRawConf:    state <= StateRawWait;
        StateRawWait:    state <= StateAddRawDisp;
        StateAddRawDisp: state <= StateAddRawConf;
        StateAddRawConf: state <= StateTotal;
        StateTotal:      state <= StateCompare;

        StateCompare: begin
          if (overflow || (pages > PageWidth'(desc.scratch_size[ScratchSizeWidth-1:PageShift]))) begin
            reason <= ReasonScratch;
          end
          state <= StateDone;
        end

        StateDone: begin
          done  <= 1'b1;
          state <= StateIdle;
        end

        default: state <= StateIdle;
      endcase
    end
  end

endmodule
