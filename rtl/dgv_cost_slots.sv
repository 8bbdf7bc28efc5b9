// =============================================================================
// dgv_cost_slots.sv
// Chunk slot ring of one image buffer
// =============================================================================

// Each slot holds one 64-byte column chunk of every buffer row of a tile. Chunks
// take slots in ring order, so the walk finds chunk k of a tile at its base slot
// plus k minus the tile's first chunk.
//
// A slot whose chunk is read for the last time by the current pair may be handed
// to the next chunk early ("chase"). Its rows are then refilled only behind the
// walk, and the walk keeps reading the old chunk until the pair is released.
module dgv_cost_slots
  import dgv_pkg::*;
  import dgv_cost_pkg::*;
#(
    parameter  int Slots       = 7,
    localparam int SlotWidth   = $clog2(Slots),
    localparam int SlotEntries = 1 << SlotWidth
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       flush,
    // Allocation by the fill unit
    input  logic                       alloc_valid,
    input  logic [      SlotWidth-1:0] alloc_slot,
    input  logic [GroupCountWidth-1:0] alloc_count,
    input  logic                       alloc_ctx,
    input  logic [     ChunkWidth-1:0] alloc_chunk,
    input  logic [    BufRowWidth-1:0] alloc_rows,
    output logic [          Slots-1:0] available,
    output logic [          Slots-1:0] chase,
    // Rows completed, in order, for a group of slots
    input  logic                       fill_valid,
    input  logic [      SlotWidth-1:0] fill_slot,
    input  logic [GroupCountWidth-1:0] fill_count,
    // Walk at issue
    input  logic                       walk_active,
    input  logic                       walk_ctx,
    input  logic                       walk_pair_bit,
    input  logic                       walk_last_pair,
    input  logic [     ChunkWidth-1:0] walk_next_low,
    // Pair released after its last read
    input  logic                       release_valid,
    input  logic                       release_ctx,
    input  logic                       release_pair_bit,
    input  logic                       release_last_pair,
    input  logic [     ChunkWidth-1:0] release_next_low,
    // Readiness of the chunks of one row of the walk
    input  logic                       query_ctx,
    input  logic [     ChunkWidth-1:0] query_low,
    input  logic [          Slots-1:0] query_base,
    input  logic [                1:0] query_span,
    input  logic [    BufRowWidth-1:0] query_rows,
    output logic                       query_ready
);

  logic [      Slots-1:0]                  owned;
  logic [      Slots-1:0]                  slot_ctx;
  logic [      Slots-1:0][ ChunkWidth-1:0] slot_chunk;
  logic [      Slots-1:0][BufRowWidth-1:0] rows_done;
  logic [      Slots-1:0][BufRowWidth-1:0] rows_total;
  logic [      Slots-1:0]                  chase_bit;
  logic [SlotEntries-1:0]                  alloc_mask;
  logic [SlotEntries-1:0]                  fill_mask;
  logic [SlotEntries-1:0][ ChunkWidth-1:0] alloc_chunks;

  // Views padded to a power of two, so that a ring index never reads past the end
  logic [SlotEntries-1:0]                  owned_view;
  logic [SlotEntries-1:0]                  ctx_view;
  logic [SlotEntries-1:0]                  chase_view;
  logic [SlotEntries-1:0][ ChunkWidth-1:0] chunk_view;
  logic [SlotEntries-1:0][BufRowWidth-1:0] done_view;

  assign owned_view = SlotEntries'(owned);
  assign ctx_view   = SlotEntries'(slot_ctx);
  assign chase_view = SlotEntries'(chase);
  assign chunk_view = (SlotEntries * ChunkWidth)'(slot_chunk);
  assign done_view  = (SlotEntries * BufRowWidth)'(rows_done);

  function automatic logic [SlotWidth-1:0] wrap(input logic [SlotWidth:0] slot);
    return (slot >= (SlotWidth + 1)'(Slots)) ? SlotWidth'(slot - (SlotWidth + 1)'(Slots))
                                             : SlotWidth'(slot);
  endfunction

  // ---------------------------------------------------------------------------
  // Group masks
  // ---------------------------------------------------------------------------
  always_comb begin
    alloc_mask   = '0;
    fill_mask    = '0;
    alloc_chunks = '0;
    for (int offset = 0; offset < MaxGroupChunks; offset++) begin
      if (offset < int'(alloc_count)) begin
        alloc_mask[wrap(alloc_slot+(SlotWidth+1)'(offset))]   = 1'b1;
        alloc_chunks[wrap(alloc_slot+(SlotWidth+1)'(offset))] = alloc_chunk + ChunkWidth'(offset);
      end
      if (offset < int'(fill_count)) begin
        fill_mask[wrap(fill_slot+(SlotWidth+1)'(offset))] = 1'b1;
      end
    end
  end

  if (SlotEntries > Slots) begin : g_pad
    logic unused_pad;
    assign unused_pad = ^{alloc_mask[SlotEntries-1:Slots], fill_mask[SlotEntries-1:Slots],
                          alloc_chunks[SlotEntries-1:Slots]};
  end

  // ---------------------------------------------------------------------------
  // Slot states
  // ---------------------------------------------------------------------------
  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    logic retiring;
    logic released;
    logic complete;

    assign complete = rows_done[slot] == rows_total[slot];
    assign retiring = walk_active && owned[slot] && !chase[slot] && slot_ctx[slot] == walk_ctx
                    && (walk_last_pair || slot_chunk[slot] < walk_next_low);
    assign released = release_valid && owned[slot] && !chase[slot]
                    && slot_ctx[slot] == release_ctx
                    && (release_last_pair || slot_chunk[slot] < release_next_low);
    // The fill unit sees availability one cycle late, which cuts a path from the
    // walk through the ring to the allocation. A slot it has just taken is held
    // back, and a group then blocks the next allocation for many cycles.
    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        available[slot] <= 1'b0;
      end else begin
        available[slot] <= (!owned[slot] || (retiring && complete))
                         && !(alloc_valid && alloc_mask[slot]);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        owned[slot] <= 1'b0;
        chase[slot] <= 1'b0;
      end else if (alloc_valid && alloc_mask[slot]) begin
        owned[slot]     <= 1'b1;
        chase[slot]     <= owned[slot];
        chase_bit[slot] <= walk_pair_bit;
      end else begin
        if (released) begin
          owned[slot] <= 1'b0;
        end
        if (release_valid && chase[slot] && chase_bit[slot] == release_pair_bit) begin
          chase[slot] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_valid && alloc_mask[slot]) begin
        slot_ctx[slot]   <= alloc_ctx;
        slot_chunk[slot] <= alloc_chunks[slot];
        rows_total[slot] <= alloc_rows;
        rows_done[slot]  <= '0;
      end else if (fill_valid && fill_mask[slot]) begin
        rows_done[slot] <= rows_done[slot] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Row readiness
  // ---------------------------------------------------------------------------
  // Every slot is tried as the base of the query, and the one-hot base of the
  // walk picks one result. This keeps the base register off the compares,
  // which the walk's issue and pair load wait on. The offset is applied on the
  // slot side for the same reason. A chunk that no longer owns its slot is one
  // being chased, whose rows stay until its pair is released.
  logic [Slots-1:0] base_ready;

  always_comb begin
    for (int base = 0; base < Slots; base++) begin
      base_ready[base] = 1'b1;
      for (int offset = 0; offset < MaxGroupChunks; offset++) begin
        logic [SlotWidth-1:0] slot;
        logic                 match;
        slot = wrap((SlotWidth + 1)'(base + offset));
        match = owned_view[slot] && ctx_view[slot] == query_ctx
              && chunk_view[slot] - ChunkWidth'(offset) == query_low;
        if (offset <= int'(query_span)) begin
          if (match) begin
            if (done_view[slot] < query_rows) begin
              base_ready[base] = 1'b0;
            end
          end else if (!chase_view[slot]) begin
            base_ready[base] = 1'b0;
          end
        end
      end
    end
  end

  assign query_ready = |(query_base & base_ready);

endmodule
