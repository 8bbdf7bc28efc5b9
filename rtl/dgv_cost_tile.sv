// =============================================================================
// dgv_cost_tile.sv
// Cost channel tile commands and their two contexts
// =============================================================================

// A command is taken when no tile is held, or when one is held and both fill
// units have asked for all of its chunks. The newest context is the one being
// fetched and the oldest the one being walked, so the channel runs ahead into
// the next tile while the current one drains.
//
// A context stays held after its last item is issued, until its last pair is
// released behind the buffer reads. Its index tags the slots it owns, so it is
// not given to a new tile before that release has freed them.
module dgv_cost_tile
  import dgv_pkg::*;
  import dgv_cost_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           flush,
    input  cost_job_t                      job,
    input  logic                           cmd_valid,
    output logic                           cmd_ready,
    input  tile_cmd_t                      cmd,
    input  logic                           fill_done,
    input  logic                           right_start,
    input  logic      [RightSlotWidth-1:0] right_start_slot,
    input  logic                           left_start,
    input  logic      [ LeftSlotWidth-1:0] left_start_slot,
    output logic                           fetch_valid,
    output logic                           fetch_new,
    output logic                           fetch_index,
    output cost_ctx_t                      fetch_ctx,
    output logic                           walk_valid,
    output logic                           walk_index,
    output cost_ctx_t                      walk_ctx,
    output logic      [RightSlotWidth-1:0] walk_right_base,
    output logic      [ LeftSlotWidth-1:0] walk_left_base,
    input  logic                           walk_pop,
    input  logic                           released,
    output logic                           busy
);

  localparam int Contexts = 2;
  localparam int SignedX = XWidth + 2;
  localparam int ProductSteps = YWidth;
  localparam int SetupSteps = ProductSteps + 2;
  localparam int HalfAddr = AddrWidth / 2;
  localparam int HalfStride = StrideWidth / 2;
  localparam int StepWidth = $clog2(SetupSteps + 1);

  // ---------------------------------------------------------------------------
  // Context store
  // ---------------------------------------------------------------------------
  cost_ctx_t                                       entries        [Contexts];
  logic      [   Contexts-1:0]                     right_based;
  logic      [   Contexts-1:0]                     left_based;
  logic      [   Contexts-1:0][RightSlotWidth-1:0] right_base;
  logic      [   Contexts-1:0][ LeftSlotWidth-1:0] left_base;
  logic                                            head;
  logic                                            draining;
  logic                                            oldest;
  logic      [            1:0]                     count;
  logic                                            write_entry;
  logic                                            tail;

  // ---------------------------------------------------------------------------
  // Setup
  // ---------------------------------------------------------------------------
  logic                                            setup_busy;
  logic                                            setup_calc;
  logic                                            setup_shape;
  tile_cmd_t                                       setup_cmd;
  cost_ctx_t                                       setup_ctx;
  logic      [  StepWidth-1:0]                     setup_step;
  logic      [StrideWidth-1:0]                     stride;
  logic      [StrideWidth-1:0]                     product_high;
  logic                                            product_carry;
  logic      [     YWidth-1:0]                     product_low;
  addr_t                                           product;
  addr_t                                           right_row_addr;
  addr_t                                           left_row_addr;
  logic                                            right_carry;
  logic                                            left_carry;
  logic                                            take;

  assign take = cmd_valid && cmd_ready;
  assign cmd_ready = !flush && !setup_busy
                   && (count == 2'd0 || (count == 2'd1 && fill_done && !fetch_new));

  // Shape of the command, registered in the first setup cycle
  logic        [LevelWidth-1:0] level;
  logic        [    XWidth-1:0] first_col;
  logic        [    XWidth-1:0] pair_last;
  logic        [    XWidth-1:0] last_col;
  logic        [    YWidth-1:0] first_row;
  logic        [  YWidth+4-1:0] tile_rows;
  logic        [  YWidth+4-1:0] rows_left;
  logic        [  YWidth+4-1:0] rows;
  logic signed [    YWidth+1:0] first_image_row;
  logic        [LevelWidth-1:0] shape_level;
  logic        [    XWidth-1:0] shape_first_col;
  logic        [    XWidth-1:0] shape_pair_last;
  logic        [    XWidth-1:0] shape_last_col;
  logic        [  YWidth+4-1:0] shape_rows;

  always_comb begin
    level           = setup_cmd.level;
    first_col       = setup_cmd.x0 << level;
    pair_last       = ((setup_cmd.cols + XWidth'(1)) >> 1) - XWidth'(1);
    last_col        = first_col + (pair_last << (level + LevelWidth'(1)));
    first_row       = setup_cmd.y0 << level;
    tile_rows       = (YWidth + 4)'(setup_cmd.rows) << level;
    rows_left       = (YWidth + 4)'(job.height) - (YWidth + 4)'(first_row);
    rows            = (tile_rows < rows_left) ? tile_rows : rows_left;
    first_image_row = $signed({2'b00, first_row}) - (YWidth + 2)'(HaloRows);
  end

  always_ff @(posedge clk) begin
    if (setup_calc) begin
      shape_level     <= level;
      shape_first_col <= first_col;
      shape_pair_last <= pair_last;
      shape_last_col  <= last_col;
      shape_rows      <= rows;
    end
  end

  // Chunk ranges of the first pair and of the tile, from the shape
  logic        [    XWidth-1:0] pair_cols;
  logic signed [   SignedX-1:0] right_low;
  logic signed [   SignedX-1:0] left_low;
  logic        [    XWidth-1:0] first_high;
  logic        [    XWidth-1:0] last_high;
  logic        [    XWidth-1:0] col_limit;
  logic        [ChunkWidth-1:0] right_first;
  logic        [ChunkWidth-1:0] left_first;
  logic        [ChunkWidth-1:0] first_chunk_high;

  always_comb begin
    pair_cols = XWidth'(2) << shape_level;
    col_limit = job.width - XWidth'(1);

    right_low = SignedX'(shape_first_col) - SignedX'(job.disp_range) + SignedX'(1 - CensusHalfCols);
    left_low = SignedX'(shape_first_col) - SignedX'(CensusHalfCols);
    first_high = shape_first_col + pair_cols + XWidth'(CensusHalfCols - 1);
    last_high = shape_last_col + pair_cols + XWidth'(CensusHalfCols - 1);
    if (first_high > col_limit) begin
      first_high = col_limit;
    end
    if (last_high > col_limit) begin
      last_high = col_limit;
    end

    right_first = (right_low < 0) ? '0 : ChunkWidth'(right_low >>> ChunkShift);
    left_first = (left_low < 0) ? '0 : ChunkWidth'(left_low >>> ChunkShift);
    first_chunk_high = ChunkWidth'(first_high >> ChunkShift);
  end

  logic [    PassWidth-1:0] pass_last;
  logic [ColCountWidth-1:0] pass_cols;

  assign pass_last = (shape_level == 3'd3) ? 2'd1 : (shape_level == 3'd4) ? 2'd3 : 2'd0;
  assign pass_cols = (shape_level == 3'd0) ? 4'd2 : (shape_level == 3'd1) ? 4'd4 : 4'd8;

  always_ff @(posedge clk) begin
    if (setup_calc) begin
      setup_ctx.first_image_row <= first_image_row;
    end
    if (setup_shape) begin
      setup_ctx.level          <= shape_level;
      setup_ctx.first_col      <= shape_first_col;
      setup_ctx.pair_last      <= shape_pair_last;
      setup_ctx.row_last       <= TileRowWidth'(shape_rows - 1'b1);
      setup_ctx.buf_rows       <= BufRowWidth'(shape_rows + (YWidth + 4)'(2 * HaloRows));
      setup_ctx.pass_last      <= pass_last;
      setup_ctx.pass_cols      <= pass_cols;
      setup_ctx.right_first    <= right_first;
      setup_ctx.left_first     <= left_first;
      setup_ctx.chunk_last     <= ChunkWidth'(last_high >> ChunkShift);
      setup_ctx.right_row_addr <= '0;
      setup_ctx.left_row_addr  <= '0;
      setup_ctx.right_group    <= GroupCountWidth'(first_chunk_high - right_first + 1'b1);
      setup_ctx.left_group     <= GroupCountWidth'(first_chunk_high - left_first + 1'b1);
    end
  end

  // Row offset of the first buffer row, one multiplier bit per cycle. The
  // product shifts right past two 16-bit adders, and the image bases are added
  // in two more cycles.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      setup_busy <= 1'b0;
      setup_calc <= 1'b0;
      setup_step <= '0;
    end else if (take) begin
      setup_busy <= 1'b1;
      setup_calc <= 1'b1;
      setup_step <= '0;
    end else if (setup_calc) begin
      setup_calc <= 1'b0;
    end else if (setup_busy) begin
      if (setup_step == StepWidth'(SetupSteps)) begin
        setup_busy <= 1'b0;
      end else begin
        setup_step <= setup_step + 1'b1;
      end
    end
  end

  assign setup_shape = setup_busy && !setup_calc && setup_step == '0;

  // The low half's carry out is not passed on in the same step. Its sum with
  // the high half's lowest bit gives the bit shifted into the low half, and
  // their carry is held and added to the high half at the next step. The last
  // held carry is added at the low base add, which reads no high half.
  logic [StrideWidth-1:0] addend;
  logic [   HalfStride:0] sum_low;
  logic [   HalfStride:0] sum_high;
  logic                   shift_bit;

  assign addend = product_low[0] ? stride : '0;
  assign sum_low = {1'b0, product_high[HalfStride-1:0]} + {1'b0, addend[HalfStride-1:0]};
  assign sum_high = {1'b0, product_high[StrideWidth-1:HalfStride]}
                  + {1'b0, addend[StrideWidth-1:HalfStride]} + (HalfStride + 1)'(product_carry);
  assign shift_bit = sum_high[0] ^ sum_low[HalfStride];

  always_ff @(posedge clk) begin
    if (take) begin
      setup_cmd <= cmd;
    end
    if (setup_calc) begin
      stride        <= job.img_stride;
      product_high  <= '0;
      product_carry <= 1'b0;
      product_low   <= (first_image_row < 0) ? '0 : YWidth'(first_image_row);
    end else if (setup_busy && setup_step < StepWidth'(ProductSteps)) begin
      product_high  <= {sum_high[HalfStride:1], shift_bit, sum_low[HalfStride-1:1]};
      product_carry <= sum_high[0] && sum_low[HalfStride];
      product_low   <= {sum_low[0], product_low[YWidth-1:1]};
    end else if (setup_busy && setup_step == StepWidth'(ProductSteps)) begin
      product_high[StrideWidth-1:HalfStride] <= product_high[StrideWidth-1:HalfStride]
                                              + HalfStride'(product_carry);
      product_carry <= 1'b0;
    end
    if (setup_busy && setup_step == StepWidth'(ProductSteps)) begin
      {right_carry, right_row_addr[HalfAddr-1:0]} <= {1'b0, job.right_base[HalfAddr-1:0]}
                                                   + {1'b0, product[HalfAddr-1:0]};
      {left_carry, left_row_addr[HalfAddr-1:0]}   <= {1'b0, job.left_base[HalfAddr-1:0]}
                                                   + {1'b0, product[HalfAddr-1:0]};
    end
    if (setup_busy && setup_step == StepWidth'(ProductSteps + 1)) begin
      right_row_addr[AddrWidth-1:HalfAddr] <= job.right_base[AddrWidth-1:HalfAddr]
                                            + product[AddrWidth-1:HalfAddr]
                                            + (AddrWidth - HalfAddr)'(right_carry);
      left_row_addr[AddrWidth-1:HalfAddr]  <= job.left_base[AddrWidth-1:HalfAddr]
                                            + product[AddrWidth-1:HalfAddr]
                                            + (AddrWidth - HalfAddr)'(left_carry);
    end
  end

  assign product     = addr_t'({product_high, product_low});

  assign write_entry = setup_busy && !setup_calc && setup_step == StepWidth'(SetupSteps);
  assign tail        = oldest ^ (count == 2'd1);

  // ---------------------------------------------------------------------------
  // Context queue
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      head        <= 1'b0;
      draining    <= 1'b0;
      count       <= '0;
      right_based <= '0;
      left_based  <= '0;
      fetch_new   <= 1'b0;
    end else begin
      fetch_new <= write_entry;
      if (walk_pop) begin
        head              <= !head;
        draining          <= 1'b1;
        right_based[head] <= 1'b0;
        left_based[head]  <= 1'b0;
      end else if (released) begin
        draining <= 1'b0;
      end
      count <= count + 2'(write_entry) - 2'(released);
      if (right_start) begin
        right_based[fetch_index] <= 1'b1;
      end
      if (left_start) begin
        left_based[fetch_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_entry) begin
      entries[tail]                <= setup_ctx;
      entries[tail].right_row_addr <= right_row_addr;
      entries[tail].left_row_addr  <= left_row_addr;
    end
    if (right_start) begin
      right_base[fetch_index] <= right_start_slot;
    end
    if (left_start) begin
      left_base[fetch_index] <= left_start_slot;
    end
  end

  // The newest context is fetched, and the walk takes the oldest one that is
  // not draining
  assign oldest          = head ^ draining;
  assign fetch_index     = oldest ^ (count == 2'd2);
  assign fetch_valid     = (count != 2'd0) && !fetch_new;
  assign fetch_ctx       = entries[fetch_index];
  assign walk_valid      = (count > 2'(draining)) && right_based[head] && left_based[head];
  assign walk_index      = head;
  assign walk_ctx        = entries[head];
  assign walk_right_base = right_base[head];
  assign walk_left_base  = left_base[head];
  assign busy            = setup_busy || (count != 2'd0);

  logic unused_inputs;
  assign unused_inputs = ^{job.census, job.w_census, job.w_ad, job.ad_thresh, setup_cmd.core_x0,
                           setup_cmd.core_x1,
                           setup_cmd.core_y0, setup_cmd.core_y1, setup_cmd.level_width,
                           setup_cmd.level_height, setup_cmd.side, setup_cmd.seeded,
                           setup_cmd.outer_iter, setup_cmd.out_kind, setup_cmd.tile_col,
                           setup_cmd.tile_row};

endmodule
