// =============================================================================
// dgv_cost.sv
// Cost channel: image buffers, census, Hamming and AD blend
// =============================================================================

// The channel walks the column pairs of a tile. For every covered level-0 row
// of a pair it issues one item per d group and pass, and each item yields the
// level-0 costs of up to eight columns at eight disparities.
//
// Pipeline: walk and buffer read, window, census, difference, weighting,
// blend, output buffer. Every stage moves together, and the output buffer of
// two beats takes the items in flight when the consumer stalls.
module dgv_cost
  import dgv_pkg::*;
  import dgv_cost_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          dgv_tile_if.engine tile,
          dgv_rd_if.client   img_rd,
          dgv_cost_if.source cost_out
);

  localparam int TagWidth = img_rd.TagWidth;
  localparam int CountOutWidth = $clog2(cost_out.Columns + 1);
  localparam int BufferDepth = 2;

  logic      flush;
  cost_job_t job;
  cost_job_t job_next;
  logic      unused_desc;

  // The job fields are stable for a whole job, so a register in front of the
  // channel costs nothing and keeps the shadow set's wires out of the datapath
  always_ff @(posedge clk) begin
    job <= job_next;
  end

  assign flush = tile.flush;
  assign job_next = '{
          width: tile.desc.width,
          height: tile.desc.height,
          disp_range: tile.desc.disp_range,
          census: tile.desc.census,
          w_census: tile.desc.w_census,
          w_ad: tile.desc.w_ad,
          ad_thresh: tile.desc.ad_thresh,
          left_base: tile.desc.left_base,
          right_base: tile.desc.right_base,
          img_stride: tile.desc.img_stride
      };
  assign unused_desc = ^{tile.desc.job_id, tile.desc.algorithm, tile.desc.levels,
                         tile.desc.half_res, tile.desc.median_en, tile.desc.iterations,
                         tile.desc.slope, tile.desc.trunc, tile.desc.outer,
                         tile.desc.tile_width, tile.desc.overlap, tile.desc.uniq_thresh,
                         tile.desc.conf_scale, tile.desc.disp_base, tile.desc.disp_stride,
                         tile.desc.conf_base, tile.desc.conf_stride, tile.desc.scratch_base,
                         tile.desc.scratch_size, tile.desc.spatial_lut, tile.desc.range_lut};

  // ---------------------------------------------------------------------------
  // Tile contexts
  // ---------------------------------------------------------------------------
  logic                           fill_done;
  logic                           right_start;
  logic      [RightSlotWidth-1:0] right_start_slot;
  logic                           right_done;
  logic                           left_start;
  logic      [ LeftSlotWidth-1:0] left_start_slot;
  logic                           left_done;
  logic                           fetch_valid;
  logic                           fetch_new;
  logic                           fetch_index;
  cost_ctx_t                      fetch_ctx;
  logic                           ctx_valid;
  logic                           ctx_index;
  cost_ctx_t                      ctx;
  logic      [RightSlotWidth-1:0] ctx_right_base;
  logic      [ LeftSlotWidth-1:0] ctx_left_base;
  logic                           ctx_pop;
  logic                           tile_busy;
  logic                           tile_released;

  assign fill_done = right_done && left_done;

  dgv_cost_tile u_tile (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .job             (job),
      .cmd_valid       (tile.cmd_valid),
      .cmd_ready       (tile.cmd_ready),
      .cmd             (tile.cmd),
      .fill_done       (fill_done),
      .right_start     (right_start),
      .right_start_slot(right_start_slot),
      .left_start      (left_start),
      .left_start_slot (left_start_slot),
      .fetch_valid     (fetch_valid),
      .fetch_new       (fetch_new),
      .fetch_index     (fetch_index),
      .fetch_ctx       (fetch_ctx),
      .walk_valid      (ctx_valid),
      .walk_index      (ctx_index),
      .walk_ctx        (ctx),
      .walk_right_base (ctx_right_base),
      .walk_left_base  (ctx_left_base),
      .walk_pop        (ctx_pop),
      .released        (tile_released),
      .busy            (tile_busy)
  );

  // ---------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------
  logic                                                                  advance;
  logic       [  ChunkWidth-1:0]                                         right_query_low;
  logic       [  RightSlots-1:0]                                         right_query_base;
  logic       [             1:0]                                         right_query_span;
  logic                                                                  right_ready;
  logic       [  ChunkWidth-1:0]                                         left_query_low;
  logic       [   LeftSlots-1:0]                                         left_query_base;
  logic       [             1:0]                                         left_query_span;
  logic                                                                  left_ready;
  logic       [ BufRowWidth-1:0]                                         query_rows;
  logic                                                                  walk_active;
  logic                                                                  walk_ctx;
  logic                                                                  walk_pair_bit;
  logic                                                                  walk_last_pair;
  logic       [  ChunkWidth-1:0]                                         walk_right_next_low;
  logic       [  ChunkWidth-1:0]                                         walk_left_next_low;
  logic       [  ChunkWidth-1:0]                                         walk_right_high;
  logic       [  ChunkWidth-1:0]                                         walk_left_high;
  logic       [TileRowWidth-1:0]                                         walk_row;
  logic                                                                  release_valid;
  logic                                                                  release_ctx;
  logic                                                                  release_pair_bit;
  logic                                                                  release_last_pair;
  logic       [  ChunkWidth-1:0]                                         release_right_next_low;
  logic       [  ChunkWidth-1:0]                                         release_left_next_low;
  logic                                                                  right_read_en;
  logic       [    RowBanks-1:0][RightWordBanks-1:0][RightAddrWidth-1:0] right_read_addr;
  logic       [    RowBanks-1:0][RightWordBanks-1:0][RightWordWidth-1:0] right_read_data;
  logic                                                                  left_read_en;
  logic       [    RowBanks-1:0][ LeftWordBanks-1:0][ LeftAddrWidth-1:0] left_read_addr;
  logic       [    RowBanks-1:0][ LeftWordBanks-1:0][ LeftWordWidth-1:0] left_read_data;
  cost_item_t                                                            read_item;

  assign tile_released = release_valid && release_last_pair;

  dgv_cost_walk u_walk (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .flush                 (flush),
      .job                   (job),
      .ctx_valid             (ctx_valid),
      .ctx_index             (ctx_index),
      .ctx                   (ctx),
      .ctx_right_base        (ctx_right_base),
      .ctx_left_base         (ctx_left_base),
      .ctx_pop               (ctx_pop),
      .right_query_low       (right_query_low),
      .right_query_base      (right_query_base),
      .right_query_span      (right_query_span),
      .right_ready           (right_ready),
      .left_query_low        (left_query_low),
      .left_query_base       (left_query_base),
      .left_query_span       (left_query_span),
      .left_ready            (left_ready),
      .query_rows            (query_rows),
      .walk_active           (walk_active),
      .walk_ctx              (walk_ctx),
      .walk_pair_bit         (walk_pair_bit),
      .walk_last_pair        (walk_last_pair),
      .walk_right_next_low   (walk_right_next_low),
      .walk_left_next_low    (walk_left_next_low),
      .walk_right_high       (walk_right_high),
      .walk_left_high        (walk_left_high),
      .walk_row              (walk_row),
      .release_valid         (release_valid),
      .release_ctx           (release_ctx),
      .release_pair_bit      (release_pair_bit),
      .release_last_pair     (release_last_pair),
      .release_right_next_low(release_right_next_low),
      .release_left_next_low (release_left_next_low),
      .advance               (advance),
      .right_read_en         (right_read_en),
      .right_read_addr       (right_read_addr),
      .left_read_en          (left_read_en),
      .left_read_addr        (left_read_addr),
      .item                  (read_item)
  );

  // ---------------------------------------------------------------------------
  // Slot rings and fill units
  // ---------------------------------------------------------------------------
  logic  [     RightSlots-1:0] right_available;
  logic  [     RightSlots-1:0] right_chase;
  logic                        right_alloc_valid;
  logic  [ RightSlotWidth-1:0] right_alloc_slot;
  logic  [GroupCountWidth-1:0] right_alloc_count;
  logic                        right_alloc_ctx;
  logic  [     ChunkWidth-1:0] right_alloc_chunk;
  logic  [    BufRowWidth-1:0] right_alloc_rows;
  logic                        right_fill_valid;
  logic  [ RightSlotWidth-1:0] right_fill_slot;
  logic  [      LeftSlots-1:0] left_available;
  logic  [      LeftSlots-1:0] left_chase;
  logic                        left_alloc_valid;
  logic  [  LeftSlotWidth-1:0] left_alloc_slot;
  logic  [GroupCountWidth-1:0] left_alloc_count;
  logic                        left_alloc_ctx;
  logic  [     ChunkWidth-1:0] left_alloc_chunk;
  logic  [    BufRowWidth-1:0] left_alloc_rows;
  logic                        left_fill_valid;
  logic  [  LeftSlotWidth-1:0] left_fill_slot;
  logic  [GroupCountWidth-1:0] fill_count;

  logic                        right_req_valid;
  logic                        right_req_grant;
  addr_t                       right_req_addr;
  logic  [                4:0] right_req_beats;
  logic  [ RightSlotWidth-1:0] right_req_slot;
  logic  [GroupCountWidth-1:0] right_req_count;
  logic  [    BufRowWidth-1:0] right_req_row;
  logic  [                3:0] right_req_first_beat;
  logic                        right_req_row_end;
  logic                        left_req_valid;
  logic                        left_req_grant;
  addr_t                       left_req_addr;
  logic  [                4:0] left_req_beats;
  logic  [  LeftSlotWidth-1:0] left_req_slot;
  logic  [GroupCountWidth-1:0] left_req_count;
  logic  [    BufRowWidth-1:0] left_req_row;
  logic  [                3:0] left_req_first_beat;
  logic                        left_req_row_end;

  dgv_cost_slots #(
      .Slots(RightSlots)
  ) u_right_slots (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .alloc_valid      (right_alloc_valid),
      .alloc_slot       (right_alloc_slot),
      .alloc_count      (right_alloc_count),
      .alloc_ctx        (right_alloc_ctx),
      .alloc_chunk      (right_alloc_chunk),
      .alloc_rows       (right_alloc_rows),
      .available        (right_available),
      .chase            (right_chase),
      .fill_valid       (right_fill_valid),
      .fill_slot        (right_fill_slot),
      .fill_count       (fill_count),
      .walk_active      (walk_active),
      .walk_ctx         (walk_ctx),
      .walk_pair_bit    (walk_pair_bit),
      .walk_last_pair   (walk_last_pair),
      .walk_next_low    (walk_right_next_low),
      .release_valid    (release_valid),
      .release_ctx      (release_ctx),
      .release_pair_bit (release_pair_bit),
      .release_last_pair(release_last_pair),
      .release_next_low (release_right_next_low),
      .query_ctx        (ctx_index),
      .query_low        (right_query_low),
      .query_base       (right_query_base),
      .query_span       (right_query_span),
      .query_rows       (query_rows),
      .query_ready      (right_ready)
  );

  dgv_cost_slots #(
      .Slots(LeftSlots)
  ) u_left_slots (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .alloc_valid      (left_alloc_valid),
      .alloc_slot       (left_alloc_slot),
      .alloc_count      (left_alloc_count),
      .alloc_ctx        (left_alloc_ctx),
      .alloc_chunk      (left_alloc_chunk),
      .alloc_rows       (left_alloc_rows),
      .available        (left_available),
      .chase            (left_chase),
      .fill_valid       (left_fill_valid),
      .fill_slot        (left_fill_slot),
      .fill_count       (fill_count),
      .walk_active      (walk_active),
      .walk_ctx         (walk_ctx),
      .walk_pair_bit    (walk_pair_bit),
      .walk_last_pair   (walk_last_pair),
      .walk_next_low    (walk_left_next_low),
      .release_valid    (release_valid),
      .release_ctx      (release_ctx),
      .release_pair_bit (release_pair_bit),
      .release_last_pair(release_last_pair),
      .release_next_low (release_left_next_low),
      .query_ctx        (ctx_index),
      .query_low        (left_query_low),
      .query_base       (left_query_base),
      .query_span       (left_query_span),
      .query_rows       (query_rows),
      .query_ready      (left_ready)
  );

  dgv_cost_fill #(
      .Slots(RightSlots),
      .Right(1'b1)
  ) u_right_fill (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .job           (job),
      .fetch_valid   (fetch_valid),
      .fetch_new     (fetch_new),
      .fetch_index   (fetch_index),
      .fetch_ctx     (fetch_ctx),
      .start         (right_start),
      .start_slot    (right_start_slot),
      .done          (right_done),
      .available     (right_available),
      .chase         (right_chase),
      .alloc_valid   (right_alloc_valid),
      .alloc_slot    (right_alloc_slot),
      .alloc_count   (right_alloc_count),
      .alloc_ctx     (right_alloc_ctx),
      .alloc_chunk   (right_alloc_chunk),
      .alloc_rows    (right_alloc_rows),
      .walk_active   (walk_active),
      .walk_ctx      (walk_ctx),
      .walk_high     (walk_right_high),
      .walk_row      (walk_row),
      .req_valid     (right_req_valid),
      .req_grant     (right_req_grant),
      .req_addr      (right_req_addr),
      .req_beats     (right_req_beats),
      .req_slot      (right_req_slot),
      .req_count     (right_req_count),
      .req_row       (right_req_row),
      .req_first_beat(right_req_first_beat),
      .req_row_end   (right_req_row_end)
  );

  dgv_cost_fill #(
      .Slots(LeftSlots),
      .Right(1'b0)
  ) u_left_fill (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .job           (job),
      .fetch_valid   (fetch_valid),
      .fetch_new     (fetch_new),
      .fetch_index   (fetch_index),
      .fetch_ctx     (fetch_ctx),
      .start         (left_start),
      .start_slot    (left_start_slot),
      .done          (left_done),
      .available     (left_available),
      .chase         (left_chase),
      .alloc_valid   (left_alloc_valid),
      .alloc_slot    (left_alloc_slot),
      .alloc_count   (left_alloc_count),
      .alloc_ctx     (left_alloc_ctx),
      .alloc_chunk   (left_alloc_chunk),
      .alloc_rows    (left_alloc_rows),
      .walk_active   (walk_active),
      .walk_ctx      (walk_ctx),
      .walk_high     (walk_left_high),
      .walk_row      (walk_row),
      .req_valid     (left_req_valid),
      .req_grant     (left_req_grant),
      .req_addr      (left_req_addr),
      .req_beats     (left_req_beats),
      .req_slot      (left_req_slot),
      .req_count     (left_req_count),
      .req_row       (left_req_row),
      .req_first_beat(left_req_first_beat),
      .req_row_end   (left_req_row_end)
  );

  // ---------------------------------------------------------------------------
  // Reads and pixel buffers
  // ---------------------------------------------------------------------------
  logic                      write_valid;
  logic                      write_right;
  logic [  RowBankWidth-1:0] write_bank;
  logic                      write_odd;
  logic [RightAddrWidth-1:0] write_right_addr;
  logic [ LeftAddrWidth-1:0] write_left_addr;
  logic [  AxiDataWidth-1:0] write_data;
  logic                      reads_idle;

  dgv_cost_reads #(
      .TagWidth(TagWidth)
  ) u_reads (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .right_valid     (right_req_valid),
      .right_grant     (right_req_grant),
      .right_addr      (right_req_addr),
      .right_beats     (right_req_beats),
      .right_slot      (right_req_slot),
      .right_count     (right_req_count),
      .right_row       (right_req_row),
      .right_first_beat(right_req_first_beat),
      .right_row_end   (right_req_row_end),
      .left_valid      (left_req_valid),
      .left_grant      (left_req_grant),
      .left_addr       (left_req_addr),
      .left_beats      (left_req_beats),
      .left_slot       (left_req_slot),
      .left_count      (left_req_count),
      .left_row        (left_req_row),
      .left_first_beat (left_req_first_beat),
      .left_row_end    (left_req_row_end),
      .rd_req_valid    (img_rd.req_valid),
      .rd_req_ready    (img_rd.req_ready),
      .rd_req_addr     (img_rd.req_addr),
      .rd_req_beats    (img_rd.req_beats),
      .rd_req_tag      (img_rd.req_tag),
      .rd_data_valid   (img_rd.data_valid),
      .rd_data         (img_rd.data),
      .rd_data_last    (img_rd.data_last),
      .rd_data_tag     (img_rd.data_tag),
      .write_valid     (write_valid),
      .write_right     (write_right),
      .write_bank      (write_bank),
      .write_odd       (write_odd),
      .write_right_addr(write_right_addr),
      .write_left_addr (write_left_addr),
      .write_data      (write_data),
      .right_fill_valid(right_fill_valid),
      .right_fill_slot (right_fill_slot),
      .left_fill_valid (left_fill_valid),
      .left_fill_slot  (left_fill_slot),
      .fill_count      (fill_count),
      .idle            (reads_idle)
  );

  dgv_cost_pixbuf u_pixbuf (
      .clk             (clk),
      .write_valid     (write_valid),
      .write_right     (write_right),
      .write_bank      (write_bank),
      .write_odd       (write_odd),
      .write_right_addr(write_right_addr),
      .write_left_addr (write_left_addr),
      .write_data      (write_data),
      .right_read_en   (right_read_en),
      .right_read_addr (right_read_addr),
      .right_read_data (right_read_data),
      .left_read_en    (left_read_en),
      .left_read_addr  (left_read_addr),
      .left_read_data  (left_read_data)
  );

  // ---------------------------------------------------------------------------
  // Census and cost datapath
  // ---------------------------------------------------------------------------
  cost_item_t                                                         window_item;
  logic             [WindowRows-1:0][RightWindow-1:0][PixelWidth-1:0] right_window;
  logic             [WindowRows-1:0][ LeftWindow-1:0][PixelWidth-1:0] left_window;
  cost_right_edge_t                                                   right_edge;
  cost_left_edge_t                                                    left_edge;
  cost_item_t                                                         census_item;
  logic             [RightCodes-1:0][   CodeBits-1:0]                 right_code;
  logic             [RightCodes-1:0][ PixelWidth-1:0]                 right_pixel;
  logic             [ LeftCodes-1:0][   CodeBits-1:0]                 left_code;
  logic             [ LeftCodes-1:0][ PixelWidth-1:0]                 left_pixel;
  cost_item_t                                                         blend_item;
  logic                                                               blend_busy;
  logic             [ LeftCodes-1:0][  CostLanes-1:0][Cost0Width-1:0] blend_cost;

  dgv_cost_window u_window (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .advance     (advance),
      .width_low   (job.width[BlockShift-1:0]),
      .item_in     (read_item),
      .right_data  (right_read_data),
      .left_data   (left_read_data),
      .item_out    (window_item),
      .right_window(right_window),
      .left_window (left_window),
      .right_edge  (right_edge),
      .left_edge   (left_edge)
  );

  dgv_cost_census u_census (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .advance     (advance),
      .job         (job),
      .item_in     (window_item),
      .right_window(right_window),
      .left_window (left_window),
      .right_edge  (right_edge),
      .left_edge   (left_edge),
      .item_out    (census_item),
      .right_code  (right_code),
      .right_pixel (right_pixel),
      .left_code   (left_code),
      .left_pixel  (left_pixel)
  );

  dgv_cost_blend u_blend (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .advance    (advance),
      .job        (job),
      .item_in    (census_item),
      .right_code (right_code),
      .right_pixel(right_pixel),
      .left_code  (left_code),
      .left_pixel (left_pixel),
      .item_out   (blend_item),
      .cost       (blend_cost),
      .busy       (blend_busy)
  );

  // ---------------------------------------------------------------------------
  // Output buffer
  // ---------------------------------------------------------------------------
  // The stall is taken from the buffer count alone, so the ready input never
  // reaches the pipeline enables in the same cycle.
  typedef struct packed {
    logic [LevelWidth-1:0]                               level;
    logic [TileRowWidth-1:0]                             row;
    logic [XWidth-1:0]                                   col;
    logic [ColCountWidth-1:0]                            col_count;
    logic [DispIdxWidth-1:0]                             d_base;
    logic                                                last;
    logic [LeftCodes-1:0][CostLanes-1:0][Cost0Width-1:0] cost;
  } beat_t;

  beat_t                             buffer       [BufferDepth];
  logic  [$clog2(BufferDepth+1)-1:0] buffer_count;
  logic                              buffer_head;
  logic                              push;
  logic                              pop;
  beat_t                             head_beat;

  logic                              unused_item;

  assign advance = buffer_count != 2'(BufferDepth);
  assign push = advance && blend_item.valid;
  assign pop = cost_out.valid && cost_out.ready;
  assign unused_item = ^{blend_item.row_bank, blend_item.right_start, blend_item.left_start,
                         blend_item.right_low_edge, blend_item.right_high_edge,
                         blend_item.left_low_edge, blend_item.left_high_edge};

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      buffer_count <= '0;
      buffer_head  <= 1'b0;
    end else begin
      buffer_count <= buffer_count + 2'(push) - 2'(pop);
      if (pop) begin
        buffer_head <= !buffer_head;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      buffer[buffer_head^(buffer_count==2'd1)] <= '{
          level: blend_item.level,
          row: blend_item.row,
          col: blend_item.col,
          col_count: blend_item.col_count,
          d_base: blend_item.d_base,
          last: blend_item.last,
          cost: blend_cost
      };
    end
  end

  assign head_beat          = buffer[buffer_head];
  assign cost_out.valid     = buffer_count != '0;
  assign cost_out.level     = head_beat.level;
  assign cost_out.row       = head_beat.row;
  assign cost_out.col       = head_beat.col;
  assign cost_out.col_count = CountOutWidth'(head_beat.col_count);
  assign cost_out.d_base    = head_beat.d_base;
  assign cost_out.last      = head_beat.last;

  always_comb begin
    for (int col = 0; col < LeftCodes; col++) begin
      for (int lane = 0; lane < CostLanes; lane++) begin
        cost_out.cost[col][lane] = CostWidth'(head_beat.cost[col][lane]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------
  logic pipeline_busy;
  logic done_q;

  assign pipeline_busy = read_item.valid || window_item.valid || census_item.valid || blend_busy;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      done_q <= 1'b0;
    end else begin
      done_q <= pop && head_beat.last;
    end
  end

  // A done loaded in the cycle before a flush is masked at the port
  assign tile.done = done_q && !flush;

  assign tile.updates = '0;
  assign tile.idle    = !tile_busy && reads_idle && !pipeline_busy && buffer_count == '0;

endmodule
