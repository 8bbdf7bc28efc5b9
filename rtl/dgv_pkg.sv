// =============================================================================
// dgv_pkg.sv
// Shared types, widths and field encodings
// =============================================================================

package dgv_pkg;

  // ---------------------------------------------------------------------------
  // Array and bus sizes
  // ---------------------------------------------------------------------------
  localparam int NumEngines = 2;
  localparam int NumPe = 64;
  localparam int NumEdges = 4;
  localparam int AddrWidth = 40;
  localparam int AxiDataWidth = 128;
  localparam int AxiStrbWidth = AxiDataWidth / 8;
  localparam int AxiIdWidth = 4;
  localparam int AxiLenWidth = 8;
  localparam int AxilAddrWidth = 12;
  localparam int AxilDataWidth = 32;
  localparam int MaxBurstBeats = 16;
  localparam int MaxReadsInFlight = 16;
  localparam int MaxWritesInFlight = 16;
  localparam int BeatBytes = AxiDataWidth / 8;

  // ---------------------------------------------------------------------------
  // Job limits
  // ---------------------------------------------------------------------------
  localparam int MinWidth = 64;
  localparam int MaxWidth = 2048;
  localparam int MinHeight = 32;
  localparam int MaxHeight = 1280;
  localparam int MinDisp = 16;
  localparam int MaxDisp = 128;
  localparam int MinIter = 4;
  localparam int MaxIter = 32;
  localparam int MaxIterDisp = 512;
  localparam int NumLevels = 5;
  localparam int MaxJobLevels = 4;
  localparam int MinTileWidth = 16;
  localparam int MaxTileWidth = 2048;
  localparam int MaxOverlap = 30;
  localparam int MinLevelWidth = 8;
  localparam int MinLevelHeight = 4;
  localparam int QueueDepth = 4;
  localparam int CompDepth = 4;
  localparam int CostLanes = 8;

  // ---------------------------------------------------------------------------
  // Field widths
  // ---------------------------------------------------------------------------
  localparam int PixelWidth = 8;
  localparam int Cost0Width = 8;
  localparam int CostWidth = 16;
  localparam int CostMax = 32767;
  localparam int MsgWidth = 16;
  localparam int NormWidth = 16;
  localparam int DispIdxWidth = 7;
  localparam int DispCntWidth = 8;
  localparam int IterWidth = 6;
  localparam int XWidth = 12;
  localparam int YWidth = 11;
  localparam int LevelWidth = 3;
  localparam int OuterWidth = 4;
  localparam int OverlapWidth = 5;
  localparam int RowWidth = 6;
  localparam int SlopeWidth = 8;
  localparam int TruncWidth = 15;
  localparam int WeightWidth = 4;
  localparam int JobIdWidth = 16;
  localparam int StrideWidth = 32;
  localparam int ScratchSizeWidth = 32;
  localparam int DispOutWidth = 16;
  localparam int ConfWidth = 8;
  localparam int SeedWidth = 8;
  localparam int FracBits = 4;
  localparam int RecipWidth = 15;
  localparam int RecipShift = 18;
  localparam int SumWidth = 23;
  localparam int CountWidth = 32;
  localparam int ReasonWidth = 5;
  localparam int StatusWidth = 3;
  localparam int SpatialEntries = 36;
  localparam int RangeEntries = 32;
  localparam int LutWidth = 8;

  localparam logic [DispOutWidth-1:0] DispInvalid = 16'hFFFF;

  // Tile height per level
  localparam int TileHeight[NumLevels] = '{64, 64, 32, 16, 8};

  // ---------------------------------------------------------------------------
  // Encodings
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    AlgoBlock        = 2'd0,
    AlgoTile         = 2'd1,
    AlgoHierarchical = 2'd2
  } algo_e;

  typedef enum logic [1:0] {
    Census5x5 = 2'd0,
    Census7x7 = 2'd1,
    Census9x7 = 2'd2
  } census_e;

  typedef enum logic [1:0] {
    EdgeNorth = 2'd0,
    EdgeEast  = 2'd1,
    EdgeSouth = 2'd2,
    EdgeWest  = 2'd3
  } edge_e;

  typedef enum logic [ReasonWidth-1:0] {
    ReasonNone      = 5'd0,
    ReasonQueueFull = 5'd1,
    ReasonAborting  = 5'd2,
    ReasonAlgorithm = 5'd3,
    ReasonFrameSize = 5'd4,
    ReasonRangeL    = 5'd5,
    ReasonIterT     = 5'd6,
    ReasonTlProduct = 5'd7,
    ReasonCensus    = 5'd8,
    ReasonLevels    = 5'd9,
    ReasonOuter     = 5'd10,
    ReasonTileWidth = 5'd11,
    ReasonOverlap   = 5'd12,
    ReasonAlign     = 5'd13,
    ReasonScratch   = 5'd14
  } reason_e;

  typedef enum logic [StatusWidth-1:0] {
    StatusOk         = 3'd0,
    StatusReadError  = 3'd1,
    StatusWriteError = 3'd2,
    StatusAborted    = 3'd3
  } status_e;

  // ---------------------------------------------------------------------------
  // Register map (byte offsets)
  // ---------------------------------------------------------------------------
  localparam logic [AxilAddrWidth-1:0] RegId = 12'h000;
  localparam logic [AxilAddrWidth-1:0] RegCtrl = 12'h008;
  localparam logic [AxilAddrWidth-1:0] RegStatus = 12'h00C;
  localparam logic [AxilAddrWidth-1:0] RegIntStatus = 12'h010;
  localparam logic [AxilAddrWidth-1:0] RegIntEnable = 12'h014;
  localparam logic [AxilAddrWidth-1:0] RegRejectCode = 12'h018;
  localparam logic [AxilAddrWidth-1:0] RegCompId = 12'h020;
  localparam logic [AxilAddrWidth-1:0] RegCompCycles = 12'h024;
  localparam logic [AxilAddrWidth-1:0] RegCompUpdates = 12'h028;
  localparam logic [AxilAddrWidth-1:0] RegCompPop = 12'h02C;
  localparam logic [AxilAddrWidth-1:0] RegJobId = 12'h100;
  localparam logic [AxilAddrWidth-1:0] RegFrame = 12'h104;
  localparam logic [AxilAddrWidth-1:0] RegAlgo = 12'h108;
  localparam logic [AxilAddrWidth-1:0] RegDisp = 12'h10C;
  localparam logic [AxilAddrWidth-1:0] RegCost = 12'h110;
  localparam logic [AxilAddrWidth-1:0] RegSmooth = 12'h114;
  localparam logic [AxilAddrWidth-1:0] RegOuter = 12'h118;
  localparam logic [AxilAddrWidth-1:0] RegTile01 = 12'h11C;
  localparam logic [AxilAddrWidth-1:0] RegTile23 = 12'h120;
  localparam logic [AxilAddrWidth-1:0] RegTile4 = 12'h124;
  localparam logic [AxilAddrWidth-1:0] RegPost = 12'h128;
  localparam logic [AxilAddrWidth-1:0] RegLeftBaseLo = 12'h130;
  localparam logic [AxilAddrWidth-1:0] RegLeftBaseHi = 12'h134;
  localparam logic [AxilAddrWidth-1:0] RegRightBaseLo = 12'h138;
  localparam logic [AxilAddrWidth-1:0] RegRightBaseHi = 12'h13C;
  localparam logic [AxilAddrWidth-1:0] RegImgStride = 12'h140;
  localparam logic [AxilAddrWidth-1:0] RegDispBaseLo = 12'h148;
  localparam logic [AxilAddrWidth-1:0] RegDispBaseHi = 12'h14C;
  localparam logic [AxilAddrWidth-1:0] RegDispStride = 12'h150;
  localparam logic [AxilAddrWidth-1:0] RegConfBaseLo = 12'h158;
  localparam logic [AxilAddrWidth-1:0] RegConfBaseHi = 12'h15C;
  localparam logic [AxilAddrWidth-1:0] RegConfStride = 12'h160;
  localparam logic [AxilAddrWidth-1:0] RegScratchLo = 12'h168;
  localparam logic [AxilAddrWidth-1:0] RegScratchHi = 12'h16C;
  localparam logic [AxilAddrWidth-1:0] RegScratchSize = 12'h170;
  localparam logic [AxilAddrWidth-1:0] RegSpatialLut = 12'h180;
  localparam logic [AxilAddrWidth-1:0] RegRangeLut = 12'h1C0;
  localparam logic [AxilDataWidth-1:0] IdValue = 32'h4447_5631;

  // Interrupt and control bits
  localparam int CtrlSubmitBit = 0;
  localparam int CtrlAbortBit = 1;
  localparam int IntDoneBit = 0;
  localparam int IntErrorBit = 1;
  localparam int IntRejectBit = 2;
  localparam int IntAbortDoneBit = 3;
  localparam int IntBits = 4;

  // ---------------------------------------------------------------------------
  // Job descriptor
  // ---------------------------------------------------------------------------
  typedef logic [AddrWidth-1:0] addr_t;

  typedef struct packed {
    logic [JobIdWidth-1:0]                   job_id;
    logic [XWidth-1:0]                       width;
    logic [YWidth-1:0]                       height;
    algo_e                                   algorithm;
    logic [LevelWidth-1:0]                   levels;
    logic                                    half_res;
    logic                                    median_en;
    census_e                                 census;
    logic [DispCntWidth-1:0]                 disp_range;
    logic [IterWidth-1:0]                    iterations;
    logic [WeightWidth-1:0]                  w_census;
    logic [WeightWidth-1:0]                  w_ad;
    logic [PixelWidth-1:0]                   ad_thresh;
    logic [SlopeWidth-1:0]                   slope;
    logic [TruncWidth-1:0]                   trunc;
    logic [NumLevels-1:0][OuterWidth-1:0]    outer;
    logic [NumLevels-1:0][XWidth-1:0]        tile_width;
    logic [OverlapWidth-1:0]                 overlap;
    logic [ConfWidth-1:0]                    uniq_thresh;
    logic [ConfWidth-1:0]                    conf_scale;
    addr_t                                   left_base;
    addr_t                                   right_base;
    logic [StrideWidth-1:0]                  img_stride;
    addr_t                                   disp_base;
    logic [StrideWidth-1:0]                  disp_stride;
    addr_t                                   conf_base;
    logic [StrideWidth-1:0]                  conf_stride;
    addr_t                                   scratch_base;
    logic [ScratchSizeWidth-1:0]             scratch_size;
    logic [SpatialEntries-1:0][LutWidth-1:0] spatial_lut;
    logic [RangeEntries-1:0][LutWidth-1:0]   range_lut;
  } job_desc_t;

  // ---------------------------------------------------------------------------
  // Tile command (scheduler to engine)
  // ---------------------------------------------------------------------------
  // Output written by the final sweep of a tile
  typedef enum logic [1:0] {
    OutNone = 2'd0,
    OutMaps = 2'd1,
    OutRaw  = 2'd2,
    OutSeed = 2'd3
  } out_kind_e;

  // Source of the messages that enter across one tile side
  typedef enum logic [1:0] {
    SideZero   = 2'd0,
    SideInit   = 2'd1,
    SideImport = 2'd2
  } side_e;

  typedef struct packed {
    logic [LevelWidth-1:0]    level;
    logic [XWidth-1:0]        x0;
    logic [YWidth-1:0]        y0;
    logic [XWidth-1:0]        cols;
    logic [RowWidth:0]        rows;
    logic [XWidth-1:0]        core_x0;
    logic [XWidth-1:0]        core_x1;
    logic [YWidth-1:0]        core_y0;
    logic [YWidth-1:0]        core_y1;
    logic [XWidth-1:0]        level_width;
    logic [YWidth-1:0]        level_height;
    logic [NumEdges-1:0][1:0] side;
    logic                     seeded;
    logic [OuterWidth-1:0]    outer_iter;    // k, from 1
    out_kind_e                out_kind;
    logic [XWidth-1:0]        tile_col;
    logic [YWidth-1:0]        tile_row;
  } tile_cmd_t;


  // ---------------------------------------------------------------------------
  // Processing element timing (owned by the PE; the store is written against it)
  // ---------------------------------------------------------------------------
  // In-beat to out-beat latency of the message outputs
  localparam int PeMsgLatency = 3;
  // Second-pass beats whose message input the PE replaces by its own copy
  localparam int PeBypassBeats = 4;
  // Last second-pass in-beat to norm_valid
  localparam int PeNormLatency = 5;
  // Cycles after the first beat at which the incoming norms are sampled
  localparam int PeNormSkew = 0;
  // In-beat to belief-beat latency
  localparam int PeBeliefLatency = 2;

  // Node information that travels with a zigzag to the selection unit
  typedef struct packed {
    logic [LevelWidth-1:0] level;
    logic [XWidth-1:0]     x_left;
    logic [YWidth-1:0]     y0;
    logic [NumPe-1:0]      col_odd;
    logic [NumPe-1:0]      final_node;
  } node_info_t;

  // ---------------------------------------------------------------------------
  // DMA request queue entries
  // ---------------------------------------------------------------------------
  // A range is a 4 KB page and the first and last 16-byte beat in it. Tags and
  // client numbers are held at their widest, so a DMA with narrower ones
  // leaves the top bits zero.
  localparam int DmaPageShift = 12;
  localparam int DmaPageWidth = AddrWidth - DmaPageShift;
  localparam int DmaBeatIndexWidth = DmaPageShift - $clog2(BeatBytes);
  localparam int DmaLenWidth = $clog2(MaxBurstBeats);
  localparam int DmaTagWidth = 8;
  localparam int DmaClientWidth = 3;

  // Read request waiting for AR
  typedef struct packed {
    logic [DmaPageWidth-1:0]      page;
    logic [DmaBeatIndexWidth-1:0] first;
    logic [DmaBeatIndexWidth-1:0] last;
    logic [DmaLenWidth-1:0]       len;
    logic [DmaClientWidth-1:0]    client;
    logic [DmaTagWidth-1:0]       tag;
  } dma_read_request_t;

  // Write request waiting for selection
  typedef struct packed {
    logic [DmaPageWidth-1:0]      page;
    logic [DmaBeatIndexWidth-1:0] first;
    logic [DmaBeatIndexWidth-1:0] last;
    logic [DmaLenWidth-1:0]       len;
    logic [DmaTagWidth-1:0]       tag;
  } dma_write_request_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic signed [MsgWidth-1:0] sat16(input logic signed [23:0] value);
    if (value > 24'sd32767) begin
      return 16'sh7FFF;
    end else if (value < -24'sd32768) begin
      return 16'sh8000;
    end
    return value[MsgWidth-1:0];
  endfunction

  // Every outer iteration but the last of a level exports across each side
  // that has a neighbour
  function automatic logic side_exports(input out_kind_e out_kind, input logic [1:0] source);
    return (out_kind == OutNone) && (side_e'(source) != SideZero);
  endfunction

endpackage
