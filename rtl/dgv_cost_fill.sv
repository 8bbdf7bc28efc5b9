// =============================================================================
// dgv_cost_fill.sv
// Chunk allocation and row reads of one image
// =============================================================================

// The chunks of a tile are allocated in column order and filled as groups of
// up to four, each buffer row of a group in one read. The first group holds at
// least the chunks of the first pair, so the walk can follow its rows as they
// arrive. Later groups wait for two free slots, which halves the reads in
// flight for the same latency, unless the walk already needs the next chunk.
module dgv_cost_fill
  import dgv_pkg::*;
  import dgv_cost_pkg::*;
#(
    parameter  int Slots       = 7,
    parameter  bit Right       = 1'b1,
    localparam int SlotWidth   = $clog2(Slots),
    localparam int SlotEntries = 1 << SlotWidth
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            flush,
    input  cost_job_t                       job,
    // Context to fetch
    input  logic                            fetch_valid,
    input  logic                            fetch_new,
    input  logic                            fetch_index,
    input  cost_ctx_t                       fetch_ctx,
    output logic                            start,
    output logic      [      SlotWidth-1:0] start_slot,
    output logic                            done,
    // Slot ring
    input  logic      [          Slots-1:0] available,
    input  logic      [          Slots-1:0] chase,
    output logic                            alloc_valid,
    output logic      [      SlotWidth-1:0] alloc_slot,
    output logic      [GroupCountWidth-1:0] alloc_count,
    output logic                            alloc_ctx,
    output logic      [     ChunkWidth-1:0] alloc_chunk,
    output logic      [    BufRowWidth-1:0] alloc_rows,
    // Walk position: its row limits the rows of a chased slot
    input  logic                            walk_active,
    input  logic                            walk_ctx,
    input  logic      [     ChunkWidth-1:0] walk_high,
    input  logic      [   TileRowWidth-1:0] walk_row,
    // Read request
    output logic                            req_valid,
    input  logic                            req_grant,
    output addr_t                           req_addr,
    output logic      [                4:0] req_beats,
    output logic      [      SlotWidth-1:0] req_slot,
    output logic      [GroupCountWidth-1:0] req_count,
    output logic      [    BufRowWidth-1:0] req_row,
    output logic      [                3:0] req_first_beat,
    output logic                            req_row_end
);

  typedef enum logic [1:0] {
    FillIdle,
    FillRun,
    FillDone
  } fill_state_e;

  localparam int PageBeatsWidth = 9;
  localparam int PageBeats = 256;
  localparam int BeatShift = 4;
  localparam int RunWidth = 3;
  localparam int HalfAddr = AddrWidth / 2;
  localparam int RoomCounts = 1 << GroupCountWidth;

  fill_state_e                       state;
  logic                              first_group;
  logic        [       ChunkWidth:0] next_chunk;
  logic        [      SlotWidth-1:0] next_slot;
  logic                              ctx_index;

  // Fields of the context being fetched, latched when its fill starts
  logic        [     ChunkWidth-1:0] chunk_last;
  logic        [GroupCountWidth-1:0] first_group_chunks;
  logic        [    BufRowWidth-1:0] buf_rows;
  logic signed [         YWidth+1:0] first_image_row;
  logic        [       HalfAddr-1:0] tile_low;
  logic        [       HalfAddr-1:0] tile_high;
  logic        [    StrideWidth-1:0] stride;

  // Group being filled
  logic                              group_valid;
  logic        [      SlotWidth-1:0] group_slot;
  logic        [GroupCountWidth-1:0] group_count;
  logic        [    SlotEntries-1:0] group_mask;
  logic        [    SlotEntries-1:0] available_view;
  logic        [    SlotEntries-1:0] chase_view;
  logic        [    BufRowWidth-1:0] row;
  logic signed [         YWidth+1:0] image_row;
  logic        [       HalfAddr-1:0] row_low;
  logic        [       HalfAddr-1:0] row_high;
  logic                              row_carry;
  addr_t                             row_addr;
  logic        [     AddrWidth-13:0] page_next;
  logic        [                4:0] row_beats;
  logic                              second_part;

  function automatic logic [SlotWidth-1:0] wrap(input logic [SlotWidth:0] slot);
    return (slot >= (SlotWidth + 1)'(Slots)) ? SlotWidth'(slot - (SlotWidth + 1)'(Slots))
                                             : SlotWidth'(slot);
  endfunction

  // ---------------------------------------------------------------------------
  // Group allocation
  // ---------------------------------------------------------------------------
  logic [       RunWidth-1:0] run;
  logic [ MaxGroupChunks-1:0] ahead;
  logic [     RoomCounts-1:0] room;
  logic                       first_room;
  logic [       ChunkWidth:0] chunks_left;
  logic [GroupCountWidth-1:0] want;
  logic                       urgent;
  logic                       can_alloc;
  logic [           XWidth:0] bytes_left;
  logic [                4:0] beats_left;
  logic [         HalfAddr:0] group_low;
  logic [       ChunkWidth:0] first_chunk;

  assign first_chunk    = (ChunkWidth + 1)'(Right ? fetch_ctx.right_first : fetch_ctx.left_first);

  assign available_view = SlotEntries'(available);
  assign chase_view     = SlotEntries'(chase);

  // Free slots ahead of next_slot, picked by next_slot itself and not by a
  // wrapped sum, and the runs of free slots as a thermometer
  always_comb begin
    ahead = '0;
    for (int offset = 0; offset < MaxGroupChunks; offset++) begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (offset < Slots && next_slot == SlotWidth'(slot)) begin
          ahead[offset] = available_view[(slot+offset)%Slots];
        end
      end
    end
    room = '0;
    room[0] = 1'b1;
    for (int count = 1; count <= MaxGroupChunks; count++) begin
      room[count] = room[count-1] && ahead[count-1];
    end
  end

  always_comb begin
    run = '0;
    for (int count = 1; count <= MaxGroupChunks; count++) begin
      if (room[count]) begin
        run = RunWidth'(count);
      end
    end
  end

  always_comb begin
    want = GroupCountWidth'(MaxGroupChunks);
    if (chunks_left < (ChunkWidth + 1)'(want)) begin
      want = GroupCountWidth'(chunks_left);
    end
    if (run < RunWidth'(want)) begin
      want = GroupCountWidth'(run);
    end
  end

  assign first_room = room[first_group_chunks];

  assign urgent = walk_active && walk_ctx == ctx_index && next_chunk <= (ChunkWidth + 1)'(walk_high);

  // Each test on want is split into its tests on chunks_left and on the free
  // run, so the decision waits only for the thermometer.
  assign can_alloc = state == FillRun && !group_valid
                   && next_chunk <= (ChunkWidth + 1)'(chunk_last)
                   && chunks_left != '0 && room[1]
                   && (first_group ? chunks_left >= (ChunkWidth + 1)'(first_group_chunks) && first_room
                                   : urgent || chunks_left == (ChunkWidth + 1)'(1)
                                     || chunks_left > (ChunkWidth + 1)'(1) && room[2]);

  assign alloc_valid = can_alloc;
  assign alloc_slot = next_slot;
  assign alloc_count = want;
  assign alloc_ctx = ctx_index;
  assign alloc_chunk = ChunkWidth'(next_chunk);
  assign alloc_rows = buf_rows;

  // Beats of each row of the group, cut at the right image edge
  assign bytes_left = (XWidth + 1)'(job.width) - (XWidth + 1)'({next_chunk, 6'b0});
  assign beats_left = (bytes_left >= (XWidth + 1)'(MaxGroupChunks * ChunkBytes)) ? 5'd16
                    : 5'((bytes_left + (XWidth + 1)'(BeatBytes - 1)) >> BeatShift);
  assign group_low = {1'b0, tile_low} + (HalfAddr + 1)'({next_chunk, 6'b0});

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic row_done;
  logic last_row;
  logic advance_image_row;

  assign last_row = row == buf_rows - 1'b1;
  assign advance_image_row = image_row >= 0 && image_row < $signed(
      {2'b00, job.height}
  ) - (YWidth + 2)'(1);

  always_ff @(posedge clk) begin
    if (!rst_n || flush || fetch_new) begin
      state       <= FillIdle;
      group_valid <= 1'b0;
      if (!rst_n || flush) begin
        next_slot <= '0;
      end
    end else begin
      case (state)
        FillIdle: begin
          if (fetch_valid) begin
            state       <= FillRun;
            first_group <= 1'b1;
            next_chunk  <= first_chunk;
            chunks_left <= (ChunkWidth + 1)'(fetch_ctx.chunk_last) - first_chunk + 1'b1;
            ctx_index   <= fetch_index;
          end
        end
        FillRun: begin
          if (can_alloc) begin
            group_valid <= 1'b1;
            first_group <= 1'b0;
            next_chunk  <= next_chunk + (ChunkWidth + 1)'(want);
            chunks_left <= chunks_left - (ChunkWidth + 1)'(want);
            next_slot   <= wrap(next_slot + (SlotWidth + 1)'(want));
          end else if (!group_valid && next_chunk > (ChunkWidth + 1)'(chunk_last)) begin
            state <= FillDone;
          end
          if (row_done && last_row) begin
            group_valid <= 1'b0;
          end
        end
        default: begin
        end
      endcase
    end
  end

  addr_t tile_start;

  assign tile_start = Right ? fetch_ctx.right_row_addr : fetch_ctx.left_row_addr;

  always_ff @(posedge clk) begin
    if (state == FillIdle) begin
      chunk_last         <= fetch_ctx.chunk_last;
      first_group_chunks <= Right ? fetch_ctx.right_group : fetch_ctx.left_group;
      buf_rows           <= fetch_ctx.buf_rows;
      first_image_row    <= fetch_ctx.first_image_row;
      tile_low           <= tile_start[HalfAddr-1:0];
      tile_high          <= tile_start[AddrWidth-1:HalfAddr];
      stride             <= job.img_stride;
    end
  end

  assign start      = state == FillIdle && fetch_valid && !fetch_new;
  assign start_slot = next_slot;
  assign done       = state == FillDone;

  // The group and row registers load whenever no group is open, so can_alloc
  // drives only the ring state. Their values are used only while group_valid.
  always_ff @(posedge clk) begin
    if (!group_valid) begin
      group_slot  <= next_slot;
      group_count <= want;
      row         <= '0;
      image_row   <= first_image_row;
      row_beats   <= (beats_left < {want, 2'b00}) ? beats_left : {want, 2'b00};
      second_part <= 1'b0;
    end else if (req_grant) begin
      if (req_row_end) begin
        row         <= row + 1'b1;
        image_row   <= image_row + 1'b1;
        second_part <= 1'b0;
      end else begin
        second_part <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Row address
  // ---------------------------------------------------------------------------
  // The address is held as two halves and the carry out of the low half, which
  // the high half takes as its carry in at the next row. No carry runs through
  // more than one half in a cycle, and only the read address resolves it.
  logic [  HalfAddr:0] step_low;
  logic [HalfAddr-1:0] step_high;

  assign step_low  = {1'b0, row_low} + (HalfAddr + 1)'(stride[HalfAddr-1:0]);
  assign step_high = row_high + HalfAddr'(stride[StrideWidth-1:HalfAddr]) + HalfAddr'(row_carry);

  always_ff @(posedge clk) begin
    if (!group_valid) begin
      row_low   <= group_low[HalfAddr-1:0];
      row_carry <= group_low[HalfAddr];
      row_high  <= tile_high;
    end else if (row_done && advance_image_row) begin
      row_low   <= step_low[HalfAddr-1:0];
      row_carry <= step_low[HalfAddr];
      row_high  <= step_high;
    end
  end

  assign row_addr = {row_high + HalfAddr'(row_carry), row_low};

  // The second read of a split row comes at least a cycle after the first,
  // and the row address holds meanwhile, so its page can be registered

  always_ff @(posedge clk) begin
    page_next <= row_addr[AddrWidth-1:12] + 1'b1;
  end

  assign row_done = req_grant && req_row_end;

  always_comb begin
    group_mask = '0;
    for (int offset = 0; offset < MaxGroupChunks; offset++) begin
      if (offset < int'(group_count)) begin
        group_mask[wrap(group_slot+(SlotWidth+1)'(offset))] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  // A row that crosses a 4 KB page goes out as two reads. While any slot of the
  // group is chased, a row is read only once the walk has left it.
  logic [PageBeatsWidth-1:0] page_room;
  logic [               4:0] first_beats;
  logic                      split;
  logic                      bounded;

  assign page_room = PageBeatsWidth'(PageBeats) - PageBeatsWidth'(row_addr[11:BeatShift]);
  assign split = page_room < PageBeatsWidth'(row_beats);
  assign first_beats = split ? 5'(page_room) : row_beats;
  assign bounded = |(chase_view & group_mask);

  assign req_valid = group_valid && state == FillRun
                   && (!bounded || (row + 1'b1) < BufRowWidth'(walk_row));
  assign req_addr = second_part ? {page_next, 12'h000} : row_addr;
  assign req_beats = second_part ? row_beats - first_beats : first_beats;
  assign req_slot = group_slot;
  assign req_count = group_count;
  assign req_row = row;
  assign req_first_beat = second_part ? 4'(first_beats) : 4'd0;
  assign req_row_end = second_part || !split;

  logic unused_inputs;
  assign unused_inputs = ^{job.disp_range, job.census, job.w_census, job.w_ad, job.ad_thresh,
                           fetch_ctx.level, fetch_ctx.first_col, fetch_ctx.pair_last,
                           fetch_ctx.row_last, fetch_ctx.pass_last, fetch_ctx.pass_cols,
                           Right ? fetch_ctx.left_first : fetch_ctx.right_first,
                           Right ? fetch_ctx.left_group : fetch_ctx.right_group,
                           Right ? fetch_ctx.left_row_addr : fetch_ctx.right_row_addr,
                           job.left_base, job.right_base};

endmodule
