// =============================================================================
// dgv_tb_tests_groups.svh  Edge tiles ending in each lane group
// =============================================================================

// Edge tile heights, none a multiple of 8, whose last row (h - 1) lies in lane
// groups 0 to 7 in turn
localparam int EdgeGroups = 8;
localparam int LaneGroupRows = 8;
localparam int EdgeHeights[EdgeGroups] = '{5, 11, 19, 30, 34, 45, 52, 63};

// ---------------------------------------------------------------------------
// edge_groups: one tile-based job per lane group, checked bit-exact
// ---------------------------------------------------------------------------
// Each frame holds three rows of level-0 tiles, so the middle row has north and
// south neighbours and the bottom row is an edge tile of h rows with a north
// neighbour. +OV sets the overlap (4 by default), +W and +TW the columns.
task test_edge_groups();
  int width = 100;
  int tile_width = 48;
  int overlap = 4;
  void'($value$plusargs("W=%d", width));
  void'($value$plusargs("TW=%d", tile_width));
  void'($value$plusargs("OV=%d", overlap));
  enable_interrupts();
  for (int group = 0; group < EdgeGroups; group++) begin
    int        edge_rows = EdgeHeights[group];
    int        pitch = TileHeight[0] - overlap;
    dgv_tb_job job = new_job(width, 2 * pitch + edge_rows, 16, 4);
    job.algorithm  = AlgoTile;
    job.outer      = '{2, 2, 2, 2, 2};
    job.tile_width = '{default: tile_width};
    job.overlap    = overlap;
    if (edge_rows <= overlap || (edge_rows - 1) / LaneGroupRows != group) begin
      fail($sformatf("edge tile of %0d rows does not end in lane group %0d", edge_rows, group));
    end
    if (tile_count(job.height, TileHeight[0], overlap) != 3) begin
      fail($sformatf("%0d rows at OV = %0d do not give three tile rows", job.height, overlap));
    end
    place_job(job);
    submit_ok(job);
    $display("lane group %0d: edge tiles of %0d rows, frame %0dx%0d, OV %0d", group, edge_rows,
             job.width, job.height, overlap);
    collect(1);
  end
endtask
