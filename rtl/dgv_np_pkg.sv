// =============================================================================
// dgv_np_pkg.sv
// Node-plane store internal types and sizes
// =============================================================================

package dgv_np_pkg;
  import dgv_pkg::*;

  // ---------------------------------------------------------------------------
  // Message banks
  // ---------------------------------------------------------------------------
  localparam int MsgBankDepth = 256;
  localparam int MsgAddrWidth = $clog2(MsgBankDepth);
  localparam int MsgWordWidth = NumEdges * MsgWidth;
  localparam int PositionCount = 4;

  // ---------------------------------------------------------------------------
  // Cost store
  // ---------------------------------------------------------------------------
  localparam int CostColumns = 2;
  localparam int CostHalfWidth = CostLanes * CostWidth;
  localparam int CostWordWidth = CostColumns * CostHalfWidth;
  localparam int CostRingDepth = 64;
  localparam int CostRingWidth = $clog2(CostRingDepth);
  localparam int CostRamDepth = 2 * CostRingDepth;
  localparam int GroupWidth = DispIdxWidth - 3;
  localparam int GroupCntWidth = GroupWidth + 1;
  localparam int PairWidth = XWidth;

  // ---------------------------------------------------------------------------
  // Norm store
  // ---------------------------------------------------------------------------
  localparam int NormChunkWidth = 128;
  localparam int NormPairWidth = 4 * NormWidth;
  localparam int DiagWidth = $clog2(MaxIter + 1);

  // ---------------------------------------------------------------------------
  // Boundary streams
  // ---------------------------------------------------------------------------
  localparam int BndBeatWidth = 5;
  localparam int SeedRows = NumPe / 2 + 2;
  localparam int RecordValues = AxiDataWidth / MsgWidth;
  localparam int ValueBeats = MaxDisp / RecordValues;
  localparam int ValueBeatWidth = $clog2(ValueBeats);
  localparam int RecordLaneWidth = $clog2(RecordValues);
  localparam int RecordAddrWidth = 3 + ValueBeatWidth;
  localparam int HorizRingDepth = 256;
  localparam int HorizAddrWidth = $clog2(HorizRingDepth);
  localparam int SideWest = 0;
  localparam int SideEast = 1;
  localparam int SideNorth = 0;
  localparam int SideSouth = 1;
  localparam int ExportSlots = 8;
  localparam int ExportSlotWidth = $clog2(ExportSlots);

  // ---------------------------------------------------------------------------
  // Lane groups
  // ---------------------------------------------------------------------------
  localparam int GroupRows = 8;
  localparam int NumGroups = NumPe / GroupRows;
  localparam int GroupIndexWidth = $clog2(NumGroups);
  localparam int DefaultChainHops = 2;
  localparam int MaxChainHops = 16;

  // ---------------------------------------------------------------------------
  // Sweep geometry
  // ---------------------------------------------------------------------------
  // Local columns run from -2 (fill) to cols + T (drain)
  localparam int ColWidth = XWidth + 2;
  localparam int FrontWidth = XWidth + 1;
  localparam int PeriodWidth = DispCntWidth + 2;
  localparam int LaneCntWidth = RowWidth + 1;

  typedef logic signed [ColWidth-1:0] column_t;

  // ---------------------------------------------------------------------------
  // Tile constants, fixed for one sweep
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [LevelWidth-1:0]    level;
    logic [XWidth-1:0]        x0;
    logic [YWidth-1:0]        y0;
    logic [XWidth-1:0]        cols;
    logic [RowWidth:0]        rows;
    logic [DispCntWidth-1:0]  disp_range;
    logic [IterWidth-1:0]     iterations;
    logic [SlopeWidth-1:0]    slope;
    logic [TruncWidth-1:0]    trunc;
    logic [NumEdges-1:0][1:0] side;
    out_kind_e                out_kind;
    logic [XWidth-1:0]        core_x0;
    logic [XWidth-1:0]        core_x1;
    logic [RowWidth:0]        core_row0;
    logic [RowWidth:0]        core_row1;
    logic                     parity;
    logic [GroupCntWidth-1:0] groups;
    logic [PairWidth-1:0]     pairs;
    logic [CostRingWidth-1:0] ring_base;
    logic [FrontWidth-1:0]    last_front;
    logic [PeriodWidth-1:0]   period;
    logic [BndBeatWidth-1:0]  record_beats;
    logic [OverlapWidth-1:0]  overlap;
    logic                     seeded;
    logic [XWidth-1:0]        level_width;
    logic [YWidth-1:0]        level_height;
  } np_tile_t;

  // ---------------------------------------------------------------------------
  // One zigzag: level t at front F, columns F - t and F - t + 1
  // ---------------------------------------------------------------------------
  // Index o in the two-entry fields is the lane's col_odd value; index i of the
  // four positions is column F - t - 1 + i.
  typedef struct packed {
    column_t                                    left;
    logic [XWidth-1:0]                          x_left;
    logic [IterWidth-1:0]                       level;
    logic                                       centralized;
    logic                                       first_level;
    logic                                       final_level;
    logic [1:0]                                 col_ok;
    logic [1:0]                                 east_in;
    logic [1:0]                                 west_in;
    logic [1:0]                                 core_col;
    logic [PositionCount-1:0][MsgAddrWidth-1:0] pos_base;
    logic [PositionCount-1:0]                   pos_parity;
    logic [1:0][1:0][1:0]                       bank_index;
    logic [1:0][1:0]                            bank_active;
    logic [1:0][CostRingWidth-1:0]              pair_base;
    logic [1:0]                                 col_half;
    logic [PairWidth-1:0]                       need_pairs;
    column_t                                    need_col;
    column_t                                    free_col;
    logic [XWidth:0]                            seed_need;
    logic                                       step_last;
    logic                                       tile_last;
    logic [PairWidth-1:0]                       free_pairs;
    logic [DiagWidth-1:0]                       diag;
    logic                                       norm_bypass;
    logic                                       prefetch;
    logic [LaneCntWidth-1:0]                    lanes;
    logic                                       descending;
  } np_zig_t;

  // ---------------------------------------------------------------------------
  // Lane edges inside the tile
  // ---------------------------------------------------------------------------
  // North and south follow the lane's row, east and west the zigzag's flags of
  // the lane's column. The norm selects and edge_zero both decode this at
  // stage 4, one as it is and the other as its complement.
  function automatic logic [NumEdges-1:0] lane_inner_edges(
      input int lane, input logic [RowWidth:0] rows, input logic [1:0] east_in,
      input logic [1:0] west_in, input logic odd);
    logic [RowWidth:0] row;
    row                         = (RowWidth + 1)'(lane);
    lane_inner_edges[EdgeNorth] = (lane != 0);
    lane_inner_edges[EdgeEast]  = east_in[odd];
    lane_inner_edges[EdgeSouth] = (row + 1 < rows);
    lane_inner_edges[EdgeWest]  = west_in[odd];
  endfunction

  // ---------------------------------------------------------------------------
  // One beat of the zigzag stream
  // ---------------------------------------------------------------------------
  // The core and the groups share the beat. Only the sequencer counts the beats
  // of a pass, so it keeps the index in a line of its own.
  typedef struct packed {
    logic                    valid;
    logic                    first;
    logic                    last;
    logic                    second;
    logic                    descending;
    logic [DispIdxWidth-1:0] d;
  } np_beat_t;

  // ---------------------------------------------------------------------------
  // Control word of the group chains
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [PositionCount-1:0][MsgAddrWidth-1:0] pos_base;
    logic [PositionCount-1:0]                   pos_parity;
    logic [1:0][1:0][1:0]                       bank_index;
    logic [1:0][1:0]                            bank_active;
    logic                                       centralized;
    logic                                       first_level;
    logic [1:0]                                 col_ok;
    logic [1:0]                                 east_in;
    logic [1:0]                                 west_in;
    logic                                       norm_bypass;
    logic [DiagWidth-1:0]                       diag;
  } np_group_zig_t;

  typedef struct packed {
    logic                     parity;
    logic [RowWidth:0]        rows;
    logic [NumEdges-1:0][1:0] side;
    logic [DispCntWidth-1:0]  disp_range;
    logic [SlopeWidth-1:0]    slope;
    logic [TruncWidth-1:0]    trunc;
    logic [RecipWidth-1:0]    recip;
    logic [OverlapWidth-1:0]  overlap;
    logic                     seeded;
    logic                     y0_odd;
    logic                     top;
  } np_group_tile_t;

  typedef struct packed {
    logic                            write;
    logic [RowWidth:0]               row;
    logic [CostRingWidth-1:0]        ring;
    logic                            fetch_a;
    logic                            fetch_b;
    logic [$clog2(CostRamDepth)-1:0] fetch_addr;
    logic [1:0]                      col_half;
  } np_cost_control_t;

  typedef struct packed {
    logic                       import_write;
    logic                       import_norm;
    logic                       import_side;
    logic [RowWidth-1:0]        import_row;
    logic [RecordLaneWidth-1:0] import_lane;
    logic                       write_west;
    logic                       write_east;
    logic [RecordAddrWidth-1:0] write_addr;
    logic                       capture_beat;
    logic [1:0]                 capture_row_bit;
    logic [1:0]                 norm_sends;
    logic [1:0]                 norm_row_bit;
    logic                       read_next;
    logic [RecordAddrWidth-1:0] read_addr_next;
    logic                       drain_grant;
    logic                       drain_side;
    logic [RowWidth-1:0]        drain_row;
    logic [BndBeatWidth-1:0]    drain_beat;
  } np_record_control_t;

  typedef struct packed {
    logic       valid;
    logic [1:0] column;
    logic       left_odd;
  } np_term_control_t;

  typedef struct packed {
    np_beat_t             beat;
    np_group_zig_t        zig;
    np_group_tile_t       tile;
    logic                 plan_valid;
    logic                 plan_prefetch;
    logic [DiagWidth-1:0] plan_diag;
    logic                 launch;
    np_cost_control_t     cost;
    np_record_control_t   record;
    np_term_control_t     term;
  } np_control_t;

  // ---------------------------------------------------------------------------
  // Port between adjacent groups
  // ---------------------------------------------------------------------------
  // Fields of the edge row that faces the neighbour: the slot of both banks
  // that points at it, the PE's message to it, the captured norm and the ring
  // entry of the row's pair
  typedef struct packed {
    logic [1:0][MsgWidth-1:0] bank;
    logic [MsgWidth-1:0]      msg;
    logic [NormWidth-1:0]     captured;
    logic [NormWidth-1:0]     ring;
  } np_edge_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic np_group_zig_t group_zig(input np_zig_t z);
    group_zig.pos_base    = z.pos_base;
    group_zig.pos_parity  = z.pos_parity;
    group_zig.bank_index  = z.bank_index;
    group_zig.bank_active = z.bank_active;
    group_zig.centralized = z.centralized;
    group_zig.first_level = z.first_level;
    group_zig.col_ok      = z.col_ok;
    group_zig.east_in     = z.east_in;
    group_zig.west_in     = z.west_in;
    group_zig.norm_bypass = z.norm_bypass;
    group_zig.diag        = z.diag;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
