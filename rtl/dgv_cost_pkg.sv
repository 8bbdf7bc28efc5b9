// =============================================================================
// dgv_cost_pkg.sv
// Cost channel geometry and internal types
// =============================================================================

package dgv_cost_pkg;
  import dgv_pkg::*;

  // ---------------------------------------------------------------------------
  // Pixel buffer geometry
  // ---------------------------------------------------------------------------
  localparam int ChunkBytes = 64;
  localparam int ChunkShift = 6;
  localparam int ChunkWidth = 5;
  localparam int HaloRows = 3;
  localparam int WindowRows = 2 * HaloRows + 1;
  localparam int MaxTileRows = 128;
  localparam int MaxBufRows = MaxTileRows + 2 * HaloRows;
  localparam int BufRowWidth = 8;
  localparam int TileRowWidth = RowWidth + 1;
  localparam int RowBanks = 8;
  localparam int RowBankWidth = 3;
  localparam int RowsPerBank = (MaxBufRows + RowBanks - 1) / RowBanks;
  localparam int MaxGroupChunks = 4;
  localparam int GroupCountWidth = 3;

  // Right image: 8-byte words in four banks, so any 32 bytes are one read
  localparam int RightSlots = 7;
  localparam int RightSlotWidth = 3;
  localparam int RightWordBytes = 8;
  localparam int RightWordBanks = 4;
  localparam int RightWordWidth = 8 * RightWordBytes;
  localparam int RightRowStride = RightSlots * 2;
  localparam int RightDepth = RowsPerBank * RightRowStride;
  localparam int RightAddrWidth = $clog2(RightDepth);

  // Left image: 16-byte words in two banks
  localparam int LeftSlots = 3;
  localparam int LeftSlotWidth = 2;
  localparam int LeftWordBytes = 16;
  localparam int LeftWordBanks = 2;
  localparam int LeftWordWidth = 8 * LeftWordBytes;
  localparam int LeftRowStride = LeftSlots * 2;
  localparam int LeftDepth = RowsPerBank * LeftRowStride;
  localparam int LeftAddrWidth = $clog2(LeftDepth);

  // Read requests in flight, one table entry each
  localparam int TableEntries = 16;
  localparam int TableIndexWidth = 4;

  // ---------------------------------------------------------------------------
  // Census and cost lanes
  // ---------------------------------------------------------------------------
  localparam int CensusCols = 9;
  localparam int CensusHalfCols = 4;
  localparam int CodeBits = 62;
  localparam int RightCodes = 16;
  localparam int LeftCodes = CostLanes;
  localparam int RightWindow = RightCodes + CensusCols - 1;
  localparam int LeftWindow = LeftCodes + CensusCols - 1;
  localparam int BlockBytes = 32;
  localparam int BlockShift = 5;
  localparam int HamWidth = 6;
  localparam int GroupWidth = 4;
  localparam int PassWidth = 2;
  localparam int ColCountWidth = 4;
  localparam int StartWidth = XWidth + 1;
  localparam int EdgeWidth = 5;

  // ---------------------------------------------------------------------------
  // Job fields used by the channel
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [XWidth-1:0]       width;
    logic [YWidth-1:0]       height;
    logic [DispCntWidth-1:0] disp_range;
    census_e                 census;
    logic [WeightWidth-1:0]  w_census;
    logic [WeightWidth-1:0]  w_ad;
    logic [PixelWidth-1:0]   ad_thresh;
    addr_t                   left_base;
    addr_t                   right_base;
    logic [StrideWidth-1:0]  img_stride;
  } cost_job_t;

  // ---------------------------------------------------------------------------
  // Tile context, formed once per tile command
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [LevelWidth-1:0]      level;
    logic [XWidth-1:0]          first_col;
    logic [XWidth-1:0]          pair_last;
    logic [TileRowWidth-1:0]    row_last;
    logic [BufRowWidth-1:0]     buf_rows;
    logic [PassWidth-1:0]       pass_last;
    logic [ColCountWidth-1:0]   pass_cols;
    logic signed [YWidth+1:0]   first_image_row;
    addr_t                      right_row_addr;
    addr_t                      left_row_addr;
    logic [ChunkWidth-1:0]      right_first;
    logic [ChunkWidth-1:0]      left_first;
    logic [ChunkWidth-1:0]      chunk_last;
    logic [GroupCountWidth-1:0] right_group;
    logic [GroupCountWidth-1:0] left_group;
  } cost_ctx_t;

  // ---------------------------------------------------------------------------
  // One issued cycle: a row, a pass of up to eight columns and a d group
  // ---------------------------------------------------------------------------
  // The edges count the window positions left of column 0 and those up to column
  // W0 - 1, each limited to the window width.
  typedef struct packed {
    logic                         valid;
    logic [LevelWidth-1:0]        level;
    logic [TileRowWidth-1:0]      row;
    logic [XWidth-1:0]            col;
    logic [ColCountWidth-1:0]     col_count;
    logic [DispIdxWidth-1:0]      d_base;
    logic                         last;
    logic [RowBankWidth-1:0]      row_bank;
    logic signed [StartWidth-1:0] right_start;
    logic signed [StartWidth-1:0] left_start;
    logic [EdgeWidth-1:0]         right_low_edge;
    logic [EdgeWidth-1:0]         right_high_edge;
    logic [EdgeWidth-1:0]         left_low_edge;
    logic [EdgeWidth-1:0]         left_high_edge;
  } cost_item_t;

  // ---------------------------------------------------------------------------
  // Edge pixels and copy selects of one image's window
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [WindowRows-1:0][PixelWidth-1:0] low_pixel;
    logic [WindowRows-1:0][PixelWidth-1:0] high_pixel;
    logic [RightWindow-1:0]                low_select;
    logic [RightWindow-1:0]                high_select;
    logic                                  low_full;
    logic                                  high_empty;
  } cost_right_edge_t;

  typedef struct packed {
    logic [WindowRows-1:0][PixelWidth-1:0] low_pixel;
    logic [WindowRows-1:0][PixelWidth-1:0] high_pixel;
    logic [LeftWindow-1:0]                 low_select;
    logic [LeftWindow-1:0]                 high_select;
    logic                                  low_full;
    logic                                  high_empty;
  } cost_left_edge_t;

endpackage
