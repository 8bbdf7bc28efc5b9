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

// ---------------------------------------------------------------------------
// random_edge_groups: random tile-based jobs whose edge tiles end in every group
// ---------------------------------------------------------------------------
// Job g has edge tiles of 8g + position[g] + 1 rows, where position is a random
// permutation of 0 to 7, so over the eight jobs the last row of an edge tile lies
// in every lane group and at every row of a group. Row 7 of group 7 would give a
// full last tile row of 64 rows, so such a permutation is drawn again. Each frame
// holds three rows of level-0 tiles and at least two tile columns, the last
// narrower than TW, so with K = 2 its tiles import on all four sides. Frames are
// 100 to 140 columns wide, which keeps two to nine tile columns.
// Jobs go in queued batches as in random, and the memory latency and ready and
// valid rates are drawn again before each batch.
task draw_memory();
  wait_memory_idle(2000);
  mem.read_latency          = random_range(4, 80);
  mem.write_latency         = random_range(2, 40);
  mem.scratch_write_latency = mem.write_latency;
  mem.ready_percent         = random_range(30, 100);
  mem.write_ready_percent   = random_range(30, 100);
  mem.valid_percent         = random_range(50, 100);
  mem.interleave            = 1'($urandom_range(1));
  read_latency_mean         = int'(mem.read_latency);
  $display("memory: read latency %0d, write latency %0d, AR ready %0d %%, AW and W ready %0d %%%s",
           mem.read_latency, mem.write_latency, mem.ready_percent, mem.write_ready_percent,
           $sformatf(", valid %0d %%, interleave %0d", mem.valid_percent, mem.interleave));
endtask

function dgv_tb_job edge_group_job(input int group, input int position);
  int        edge_rows = LaneGroupRows * group + position + 1;
  int        overlap_limit = min_int(MaxOverlap, min_int(TileHeight[0] / 2 - 1, edge_rows - 1));
  int        tile_width;
  int        rows;
  int        last_rows;
  int        columns;
  int        last_columns;
  dgv_tb_job job = new_job();

  // Cost, smoothing and post-pass fields as in random, then the tile geometry
  job.randomize_legal(1 << AlgoTile, 200, 80);
  job.half_res       = 0;
  job.disp_range     = random_range(MinDisp, 32);
  job.iterations     = random_even(MinIter, 6);
  job.scene_max_disp = random_range(1, job.disp_range - 1);
  job.overlap        = random_even(0, overlap_limit);
  tile_width         = random_even(max_int(MinTileWidth, 2 * job.overlap + 2), 96);
  job.tile_width     = '{default: tile_width};
  job.outer          = '{default: 2};
  job.height         = 2 * (TileHeight[0] - job.overlap) + edge_rows;
  do begin
    job.width = random_range(100, 140);
  end while ((job.width - job.overlap) % (tile_width - job.overlap) == 0);

  // The draw must give the geometry that the test claims
  rows      = tile_count(job.height, TileHeight[0], job.overlap);
  last_rows = job.height - (rows - 1) * (TileHeight[0] - job.overlap);
  if (rows != 3 || last_rows - 1 != LaneGroupRows * group + position) begin
    fail($sformatf(
         "%0d rows at OV = %0d give %0d tile rows, the last %0d high",
         job.height,
         job.overlap,
         rows,
         last_rows
         ));
  end
  columns      = tile_count(job.width, tile_width, job.overlap);
  last_columns = job.width - (columns - 1) * (tile_width - job.overlap);
  if (columns < 2 || last_columns >= tile_width || last_columns <= job.overlap) begin
    fail($sformatf(
         "%0d columns at TW = %0d, OV = %0d give %0d tile columns, the last %0d wide",
         job.width,
         tile_width,
         job.overlap,
         columns,
         last_columns
         ));
  end
  return job;
endfunction

task test_random_edge_groups();
  int        position  [$];
  int        group = 0;
  dgv_tb_job job;
  for (int row = 0; row < LaneGroupRows; row++) position.push_back(row);
  do position.shuffle(); while (position[EdgeGroups-1] == LaneGroupRows - 1);
  $display("edge rows in lane groups 0 to 7 at positions %p", position);
  enable_interrupts();
  while (group < EdgeGroups) begin
    int batch = min_int(EdgeGroups - group, random_range(1, QueueDepth));
    draw_memory();
    for (int i = 0; i < batch; i++) begin
      job = edge_group_job(group, position[group]);
      place_job(job);
      submit_ok(job);
      $display("job %0d: lane group %0d, row %0d, edge tiles of %0d rows, %0d tile columns",
               job.job_id, group, position[group], LaneGroupRows * group + position[group] + 1,
               tile_count(job.width, job.tile_width[0], job.overlap));
      group++;
    end
    collect_all();
  end
endtask
