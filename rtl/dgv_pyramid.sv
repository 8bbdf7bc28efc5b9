// =============================================================================
// dgv_pyramid.sv
// Coarse-level data costs from level-0 cost rows
// =============================================================================

// A level-l cost is the sum of its 2^l x 2^l level-0 block, where the missing
// column or row at the odd edge of every finer level is a copy of that level's
// last one. The copies only scale terms by powers of two, so each level-0 cost
// is shifted left by its column weight and summed across the beat, and each
// row sum is shifted left by the row weight and added into one accumulator
// entry per d group. Level-0 beats pass straight through.
//
// Example, W0 = 6: W1 = 3 and W2 = 2. Level-2 column 1 is level-1 columns 2
// and 2 (a copy), that is 2 * (c(4) + c(5)), while clamping at level 0 would
// give c(4) + 3 * c(5).
module dgv_pyramid
  import dgv_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          dgv_tile_if.engine tile,
          dgv_cost_if.sink   cost_in,
          dgv_cost_if.source cost_out
);

  localparam int InColumns = cost_in.Columns;
  localparam int OutColumns = cost_out.Columns;
  localparam int InCountWidth = $clog2(InColumns + 1);
  localparam int OutCountWidth = $clog2(OutColumns + 1);
  localparam int Halves = 2;
  localparam int CoarseLevels = NumLevels - 1;
  localparam int ShiftWidth = 4;
  localparam int Weights = CoarseLevels + 1;
  localparam int AccWidth = 16;
  localparam int Groups = MaxDisp / CostLanes;
  localparam int GroupIndexWidth = $clog2(Groups);
  localparam int Contexts = 2;
  localparam int OutDepth = 8;
  localparam int OutCounterWidth = $clog2(OutDepth + 1);
  localparam int OutIndexWidth = $clog2(OutDepth);
  localparam int TileRowWidth = RowWidth + 1;
  localparam int EntryWidth = Halves * CostLanes * AccWidth;

  logic flush;
  assign flush = tile.flush;

  // ---------------------------------------------------------------------------
  // Level sizes of the job
  // ---------------------------------------------------------------------------
  logic [CoarseLevels-1:0][XWidth-1:0] level_width;
  logic [CoarseLevels-1:0][YWidth-1:0] level_height;

  always_comb begin
    for (int level = 0; level < CoarseLevels; level++) begin
      level_width[level]  = XWidth'(((XWidth + 4)'(tile.desc.width)
                          + (XWidth + 4)'((1 << level) - 1)) >> level);
      level_height[level] = YWidth'(((YWidth + 4)'(tile.desc.height)
                          + (YWidth + 4)'((1 << level) - 1)) >> level);
    end
  end

  // ---------------------------------------------------------------------------
  // Tile contexts
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [LevelWidth-1:0]   level;
    logic [YWidth-1:0]       first_row;
    logic [TileRowWidth-1:0] row_last;
    logic [XWidth-1:0]       width;
  } pyr_ctx_t;

  pyr_ctx_t              ctx_entries[Contexts];
  logic                  ctx_head;
  logic     [       1:0] ctx_count;
  logic                  ctx_take;
  logic                  ctx_pop;
  pyr_ctx_t              new_ctx;
  pyr_ctx_t              ctx;
  logic     [YWidth+4:0] tile_rows;
  logic     [YWidth+4:0] rows_left;

  assign tile.cmd_ready = !flush && ctx_count != 2'(Contexts);
  assign ctx_take       = tile.cmd_valid && tile.cmd_ready;

  always_comb begin
    new_ctx.level     = tile.cmd.level;
    new_ctx.first_row = tile.cmd.y0 << tile.cmd.level;
    new_ctx.width     = tile.cmd.level_width;
    tile_rows         = (YWidth + 5)'(tile.cmd.rows) << tile.cmd.level;
    rows_left         = (YWidth + 5)'(tile.desc.height) - (YWidth + 5)'(new_ctx.first_row);
    new_ctx.row_last  = TileRowWidth'(((tile_rows < rows_left) ? tile_rows : rows_left) - 1'b1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      ctx_head  <= 1'b0;
      ctx_count <= '0;
    end else begin
      if (ctx_pop) begin
        ctx_head <= !ctx_head;
      end
      ctx_count <= ctx_count + 2'(ctx_take) - 2'(ctx_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (ctx_take) begin
      ctx_entries[ctx_head^(ctx_count==2'd1)] <= new_ctx;
    end
  end

  assign ctx = ctx_entries[ctx_head];

  // ---------------------------------------------------------------------------
  // Input stage: weights and block position
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [LevelWidth-1:0]                               level;
    logic [TileRowWidth-1:0]                             row;
    logic [XWidth-1:0]                                   col;
    logic [InCountWidth-1:0]                             col_count;
    logic [DispIdxWidth-1:0]                             d_base;
    logic                                                last;
    logic [XWidth-1:0]                                   width;
    logic                                                half;
    logic [Halves-1:0]                                   init;
    logic                                                emit;
    logic [ShiftWidth-1:0]                               row_shift;
    logic [InColumns-1:0][Halves-1:0][Weights-1:0]       weight;
    logic [InColumns-1:0][CostLanes-1:0][Cost0Width-1:0] cost;
  } in_beat_t;

  logic                           accept;
  logic                           in_valid;
  in_beat_t                       in_beat;
  in_beat_t                       in_next;
  logic     [OutCounterWidth-1:0] out_count;
  logic                           weigh_valid;
  logic                           sum_valid;

  assign accept = cost_in.valid && cost_in.ready;
  assign ctx_pop = accept && cost_in.last;

  // Inputs are taken only when the output buffer has room for every beat in flight
  assign cost_in.ready = !flush && ctx_count != '0
                       && (OutCounterWidth + 2)'(out_count) + (OutCounterWidth + 2)'(in_valid)
                        + (OutCounterWidth + 2)'(weigh_valid) + (OutCounterWidth + 2)'(sum_valid)
                        < (OutCounterWidth + 2)'(OutDepth);

  always_comb begin
    logic [      YWidth-1:0]                 image_row;
    logic [TileRowWidth-1:0]                 block_mask;
    logic [  ShiftWidth-1:0]                 row_shift;
    logic [             1:0]                 pass;
    logic                                    first_pass;
    logic                                    last_pass;
    logic                                    first_row;
    logic                                    last_row;
    logic [   InColumns-1:0][ShiftWidth-1:0] shift;
    logic [   InColumns-1:0][    Halves-1:0] route;

    in_next           = '0;
    in_next.level     = ctx.level;
    in_next.row       = cost_in.row;
    in_next.col       = cost_in.col;
    in_next.col_count = InCountWidth'(cost_in.col_count);
    in_next.d_base    = cost_in.d_base;
    in_next.last      = cost_in.last;
    in_next.width     = ctx.width;
    for (int column = 0; column < InColumns; column++) begin
      for (int lane = 0; lane < CostLanes; lane++) begin
        in_next.cost[column][lane] = Cost0Width'(cost_in.cost[column][lane]);
      end
    end

    // Row weight: one doubling at every finer level whose last row is copied
    image_row = ctx.first_row + YWidth'(cost_in.row);
    row_shift = '0;
    for (int level = 0; level < CoarseLevels; level++) begin
      logic [YWidth-1:0] ancestor;
      ancestor = image_row >> level;
      if (level < int'(ctx.level) && !ancestor[0] && ancestor + 1'b1 == level_height[level]) begin
        row_shift = row_shift + 1'b1;
      end
    end

    // Column weights
    for (int column = 0; column < InColumns; column++) begin
      logic [    XWidth-1:0] image_col;
      logic [ShiftWidth-1:0] col_shift;
      image_col = cost_in.col + XWidth'(column);
      col_shift = '0;
      for (int level = 0; level < CoarseLevels; level++) begin
        logic [XWidth-1:0] ancestor;
        ancestor = image_col >> level;
        if (level < int'(ctx.level) && !ancestor[0] && ancestor + 1'b1 == level_width[level]) begin
          col_shift = col_shift + 1'b1;
        end
      end
      shift[column] = col_shift;
    end
    in_next.row_shift = row_shift;

    // Position in the block: rows of the block, then passes of a level column
    block_mask        = TileRowWidth'((1 << ctx.level) - 1);
    first_row         = (cost_in.row & block_mask) == '0;
    last_row          = (cost_in.row & block_mask) == block_mask || cost_in.row == ctx.row_last;
    pass              = 2'(cost_in.col >> 3);
    case (ctx.level)
      3'd3: begin
        in_next.half = pass[0];
        first_pass   = 1'b1;
        last_pass    = pass[0];
      end
      3'd4: begin
        in_next.half = pass[1];
        first_pass   = !pass[0];
        last_pass    = pass == 2'd3;
      end
      default: begin
        in_next.half = 1'b0;
        first_pass   = 1'b1;
        last_pass    = 1'b1;
      end
    endcase
    // Level columns that each beat column adds into
    for (int column = 0; column < InColumns; column++) begin
      logic half;
      case (ctx.level)
        3'd0:    half = 1'(column);
        3'd1:    half = 1'(column / 2);
        3'd2:    half = 1'(column / 4);
        default: half = in_next.half;
      endcase
      route[column] = '0;
      if (column < int'(cost_in.col_count) && (ctx.level != '0 || column < Halves)
          && (ctx.level > 3'd1 || column < 2 * Halves)) begin
        route[column][half] = 1'b1;
      end
    end

    // The weights are registered as one-hot selects per column and half, so
    // the weighing stage starts with an AND-OR row instead of a shift decode
    // that fans out to every lane ahead of the adder tree.
    for (int column = 0; column < InColumns; column++) begin
      for (int half = 0; half < Halves; half++) begin
        for (int amount = 0; amount < Weights; amount++) begin
          in_next.weight[column][half][amount] = route[column][half]
                                               && shift[column] == ShiftWidth'(amount);
        end
      end
    end

    if (ctx.level < 3'd3) begin
      in_next.init = {Halves{first_row}};
    end else begin
      in_next.init = (first_row && first_pass) ? (Halves'(1) << in_next.half) : '0;
    end
    in_next.emit = last_row && last_pass;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      in_beat <= in_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Weighted column sums
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [LevelWidth-1:0]                          level;
    logic [TileRowWidth-1:0]                        row;
    logic [XWidth-1:0]                              col;
    logic [OutCountWidth-1:0]                       col_count;
    logic [DispIdxWidth-1:0]                        d_base;
    logic                                           last;
    logic                                           half;
    logic [Halves-1:0]                              init;
    logic                                           emit;
    logic [ShiftWidth-1:0]                          row_shift;
    logic [Halves-1:0][CostLanes-1:0][AccWidth-1:0] partial;
  } weigh_beat_t;

  weigh_beat_t weigh_beat;
  weigh_beat_t weigh_next;

  always_comb begin
    logic [XWidth-1:0] level_col;

    weigh_next.level     = in_beat.level;
    weigh_next.row       = in_beat.row >> in_beat.level;
    weigh_next.d_base    = in_beat.d_base;
    weigh_next.last      = in_beat.last;
    weigh_next.half      = in_beat.half;
    weigh_next.init      = in_beat.init;
    weigh_next.emit      = in_beat.emit;
    weigh_next.row_shift = in_beat.row_shift;
    level_col            = (in_beat.col >> in_beat.level) & ~XWidth'(1);

    if (in_beat.level == '0) begin
      weigh_next.col       = in_beat.col;
      weigh_next.col_count = OutCountWidth'(in_beat.col_count);
    end else begin
      weigh_next.col = level_col;
      weigh_next.col_count = (level_col + 1'b1 < in_beat.width) ? OutCountWidth'(2)
                                                                : OutCountWidth'(1);
    end

    for (int half = 0; half < Halves; half++) begin
      for (int lane = 0; lane < CostLanes; lane++) begin
        logic [AccWidth-1:0] sum;
        sum = '0;
        for (int column = 0; column < InColumns; column++) begin
          logic [AccWidth-1:0] term;
          term = '0;
          for (int amount = 0; amount < Weights; amount++) begin
            term = term | ({AccWidth{in_beat.weight[column][half][amount]}}
                           & (AccWidth'(in_beat.cost[column][lane]) << amount));
          end
          sum = sum + term;
        end
        weigh_next.partial[half][lane] = sum;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      weigh_valid <= 1'b0;
    end else begin
      weigh_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      weigh_beat <= weigh_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Row accumulation
  // ---------------------------------------------------------------------------
  // One entry per d group. Beats of one group are at least two apart because L
  // is at least 16, so a read never meets the write of the same entry.
  logic        [GroupIndexWidth-1:0] read_group;
  logic        [     EntryWidth-1:0] acc_read;
  logic                              acc_write;
  logic        [GroupIndexWidth-1:0] write_group;
  logic        [     EntryWidth-1:0] acc_write_data;
  weigh_beat_t                       sum_beat;

  assign read_group = GroupIndexWidth'(weigh_beat.d_base >> 3);

  dgv_ram_1r1w #(
      .Width(EntryWidth),
      .Depth(Groups)
  ) u_acc (
      .clk       (clk),
      .write_en  (acc_write),
      .write_addr(write_group),
      .write_data(acc_write_data),
      .write_mask('1),
      .read_en   (weigh_valid),
      .read_addr (read_group),
      .read_data (acc_read)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= weigh_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (weigh_valid) begin
      sum_beat <= weigh_beat;
    end
  end

  logic [Halves-1:0][CostLanes-1:0][AccWidth-1:0] acc_old;
  logic [Halves-1:0][CostLanes-1:0][AccWidth-1:0] acc_new;

  assign acc_old = acc_read;

  always_comb begin
    for (int half = 0; half < Halves; half++) begin
      logic touched;
      touched = sum_beat.level < 3'd3 || sum_beat.half == 1'(half);
      for (int lane = 0; lane < CostLanes; lane++) begin
        logic [AccWidth-1:0] row_sum;
        row_sum = sum_beat.partial[half][lane] << sum_beat.row_shift;
        if (sum_beat.init[half]) begin
          acc_new[half][lane] = row_sum;
        end else if (touched) begin
          acc_new[half][lane] = acc_old[half][lane] + row_sum;
        end else begin
          acc_new[half][lane] = acc_old[half][lane];
        end
      end
    end
  end

  assign acc_write      = sum_valid && sum_beat.level != '0;
  assign write_group    = GroupIndexWidth'(sum_beat.d_base >> 3);
  assign acc_write_data = acc_new;

  // ---------------------------------------------------------------------------
  // Output buffer
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [LevelWidth-1:0]                               level;
    logic [TileRowWidth-1:0]                             row;
    logic [XWidth-1:0]                                   col;
    logic [OutCountWidth-1:0]                            col_count;
    logic [DispIdxWidth-1:0]                             d_base;
    logic                                                last;
    logic [OutColumns-1:0][CostLanes-1:0][CostWidth-1:0] cost;
  } out_beat_t;

  out_beat_t                     out_buffer[OutDepth];
  logic      [OutIndexWidth-1:0] out_head;
  logic      [OutIndexWidth-1:0] out_tail;
  logic                          out_push;
  logic                          out_pop;
  out_beat_t                     out_next;
  out_beat_t                     out_beat;

  always_comb begin
    out_next.level     = sum_beat.level;
    out_next.row       = sum_beat.row;
    out_next.col       = sum_beat.col;
    out_next.col_count = sum_beat.col_count;
    out_next.d_base    = sum_beat.d_base;
    out_next.last      = sum_beat.last;
    for (int column = 0; column < OutColumns; column++) begin
      for (int lane = 0; lane < CostLanes; lane++) begin
        logic [AccWidth-1:0] value;
        value = (sum_beat.level == '0) ? sum_beat.partial[column][lane] : acc_new[column][lane];
        out_next.cost[column][lane] = (value > AccWidth'(CostMax)) ? CostWidth'(CostMax)
                                                                   : CostWidth'(value);
      end
    end
  end

  function automatic logic [OutIndexWidth-1:0] next_index(input logic [OutIndexWidth-1:0] index);
    return (index == OutIndexWidth'(OutDepth - 1)) ? '0 : index + 1'b1;
  endfunction

  assign out_push = sum_valid && (sum_beat.level == '0 || sum_beat.emit);
  assign out_pop  = cost_out.valid && cost_out.ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      out_head  <= '0;
      out_tail  <= '0;
      out_count <= '0;
    end else begin
      if (out_push) begin
        out_tail <= next_index(out_tail);
      end
      if (out_pop) begin
        out_head <= next_index(out_head);
      end
      out_count <= out_count + OutCounterWidth'(out_push) - OutCounterWidth'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (out_push) begin
      out_buffer[out_tail] <= out_next;
    end
  end

  assign out_beat           = out_buffer[out_head];
  assign cost_out.valid     = out_count != '0;
  assign cost_out.level     = out_beat.level;
  assign cost_out.row       = out_beat.row;
  assign cost_out.col       = out_beat.col;
  assign cost_out.col_count = out_beat.col_count;
  assign cost_out.d_base    = out_beat.d_base;
  assign cost_out.cost      = out_beat.cost;
  assign cost_out.last      = out_beat.last;

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------
  logic done_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      done_q <= 1'b0;
    end else begin
      done_q <= out_pop && out_beat.last;
    end
  end

  // A done loaded in the cycle before a flush is masked at the port
  assign tile.done = done_q && !flush;

  assign tile.updates = '0;
  assign tile.idle = ctx_count == '0 && !in_valid && !weigh_valid && !sum_valid && out_count == '0;

  logic unused_inputs;
  assign unused_inputs = ^{cost_in.level, tile.cmd.x0, tile.cmd.cols, tile.cmd.core_x0,
                           tile.cmd.core_x1, tile.cmd.core_y0, tile.cmd.core_y1,
                           tile.cmd.level_height, tile.cmd.side, tile.cmd.seeded,
                           tile.cmd.outer_iter, tile.cmd.out_kind, tile.cmd.tile_col,
                           tile.cmd.tile_row, tile.desc.job_id, tile.desc.algorithm,
                           tile.desc.levels, tile.desc.half_res, tile.desc.median_en,
                           tile.desc.census, tile.desc.disp_range, tile.desc.iterations,
                           tile.desc.w_census, tile.desc.w_ad, tile.desc.ad_thresh,
                           tile.desc.slope, tile.desc.trunc, tile.desc.outer,
                           tile.desc.tile_width, tile.desc.overlap, tile.desc.uniq_thresh,
                           tile.desc.conf_scale, tile.desc.left_base, tile.desc.right_base,
                           tile.desc.img_stride, tile.desc.disp_base, tile.desc.disp_stride,
                           tile.desc.conf_base, tile.desc.conf_stride, tile.desc.scratch_base,
                           tile.desc.scratch_size, tile.desc.spatial_lut, tile.desc.range_lut};

endmodule
