// =============================================================================
// dgv_bnd_if.sv
// Boundary records and seeds between boundary unit and store
// =============================================================================

// The boundary unit and the store take the same tile commands in the same
// order, and each stream carries exactly the beats that its tile's command
// implies, so no stream needs a tile marker. A record beat holds eight 16-bit
// values of one boundary record (design specification, section 2.5, and the
// interface's record format), value L being the norm and the rest padding.
interface dgv_bnd_if;
  import dgv_pkg::*;

  localparam int BeatIndexWidth = 5;
  localparam int SeedRows = NumPe / 2 + 2;

  // ---------------------------------------------------------------------------
  // Vertical imports
  // ---------------------------------------------------------------------------
  // Records of the west side (side 0), then of the east side (side 1), each in
  // row order, for the sides whose source is SideImport.
  logic                                      vert_valid;
  logic                                      vert_ready;
  logic                                      vert_side;
  logic  [      RowWidth-1:0]                vert_pos;
  logic  [BeatIndexWidth-1:0]                vert_beat;
  logic  [  AxiDataWidth-1:0]                vert_data;

  // ---------------------------------------------------------------------------
  // Horizontal imports
  // ---------------------------------------------------------------------------
  // For each tile-local column in order, the north record (side 0) and then the
  // south record (side 1), for the sides whose source is SideImport.
  logic                                      horiz_valid;
  logic                                      horiz_ready;
  logic                                      horiz_side;
  logic  [        XWidth-1:0]                horiz_pos;
  logic  [BeatIndexWidth-1:0]                horiz_beat;
  logic  [  AxiDataWidth-1:0]                horiz_data;

  // ---------------------------------------------------------------------------
  // Seeds
  // ---------------------------------------------------------------------------
  // In a seeded tile, one parent column per beat from floor(max(x0 - 1, 0) / 2)
  // to floor(min(x0 + cols, W - 1) / 2). Entry r is the parent seed of row
  // floor(max(y0 - 1, 0) / 2) + r; entries past the last parent row are don't-care.
  logic                                      seed_valid;
  logic                                      seed_ready;
  logic  [        XWidth-1:0]                seed_col;
  logic  [      SeedRows-1:0][SeedWidth-1:0] seed_data;

  // ---------------------------------------------------------------------------
  // Exports
  // ---------------------------------------------------------------------------
  // Every beat of a record is sent in a row, and the records of one side in
  // position order. last marks the final beat of a side. Records of different
  // sides may alternate.
  logic                                      exp_valid;
  logic                                      exp_ready;
  edge_e                                     exp_side;
  logic  [        XWidth-1:0]                exp_pos;
  logic  [BeatIndexWidth-1:0]                exp_beat;
  logic  [  AxiDataWidth-1:0]                exp_data;
  logic                                      exp_last;

  modport store(
      input vert_valid,
      output vert_ready,
      input vert_side,
      input vert_pos,
      input vert_beat,
      input vert_data,
      input horiz_valid,
      output horiz_ready,
      input horiz_side,
      input horiz_pos,
      input horiz_beat,
      input horiz_data,
      input seed_valid,
      output seed_ready,
      input seed_col,
      input seed_data,
      output exp_valid,
      input exp_ready,
      output exp_side,
      output exp_pos,
      output exp_beat,
      output exp_data,
      output exp_last
  );

  modport boundary(
      output vert_valid,
      input vert_ready,
      output vert_side,
      output vert_pos,
      output vert_beat,
      output vert_data,
      output horiz_valid,
      input horiz_ready,
      output horiz_side,
      output horiz_pos,
      output horiz_beat,
      output horiz_data,
      output seed_valid,
      input seed_ready,
      output seed_col,
      output seed_data,
      input exp_valid,
      output exp_ready,
      input exp_side,
      input exp_pos,
      input exp_beat,
      input exp_data,
      input exp_last
  );

  modport monitor(
      input vert_valid,
      input vert_ready,
      input vert_side,
      input vert_pos,
      input vert_beat,
      input vert_data,
      input horiz_valid,
      input horiz_ready,
      input horiz_side,
      input horiz_pos,
      input horiz_beat,
      input horiz_data,
      input seed_valid,
      input seed_ready,
      input seed_col,
      input seed_data,
      input exp_valid,
      input exp_ready,
      input exp_side,
      input exp_pos,
      input exp_beat,
      input exp_data,
      input exp_last
  );

endinterface
