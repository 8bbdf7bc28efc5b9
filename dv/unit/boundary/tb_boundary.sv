// =============================================================================
// tb_boundary.sv  Unit testbench of the boundary unit
// =============================================================================

// A job's tiles are issued in the scheduler's order, level by level and outer
// iteration by outer iteration. The testbench plays both DMAs and the store.
// Reads return a pattern that depends on the address, so every streamed beat
// shows which address it came from. Addresses are expected from the scratch
// layout worked out here, whose total is checked against the reference model.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_boundary;
  import dgv_pkg::*;

  import "DPI-C" function int dgv_dpi_scratch_size(input int regs[128]);

  localparam int WatchdogCycles = 20_000_000;
  localparam int StallCycles = 200_000;
  localparam int TagWidth = 7;
  localparam int MaxErrorsShown = 20;
  localparam int SeedRows = NumPe / 2 + 2;
  localparam longint PageBytes = 4096;

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------
  logic   clk;
  logic   rst_n;
  longint cycle;
  int     errors;

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
    end
  end

  dgv_tile_if tile ();
  dgv_bnd_if bnd ();
  dgv_rd_if #(.TagWidth(TagWidth)) rd ();
  dgv_wr_if #(.TagWidth(TagWidth)) wr ();

  dgv_boundary u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .tile (tile),
      .bnd  (bnd),
      .rd   (rd),
      .wr   (wr)
  );

  logic unused_updates;
  assign unused_updates = ^tile.updates;

  function automatic void fail(string text);
    if (errors < MaxErrorsShown) $error("%s", text);
    errors++;
  endfunction

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  int frame_width;
  int frame_height;
  int algorithm;
  int job_levels;
  int half_res;
  int disp_range;
  int overlap;
  int outer;
  int tile_widths[NumLevels];
  int ready_percent;
  int store_percent;
  int latency;
  int release_percent;
  int released;
  int flush_tile;
  int tile_limit;

  initial begin
    if (!$value$plusargs("width=%d", frame_width)) frame_width = 256;
    if (!$value$plusargs("height=%d", frame_height)) frame_height = 160;
    // 1 tile-based, 2 hierarchical
    if (!$value$plusargs("algo=%d", algorithm)) algorithm = 1;
    if (!$value$plusargs("levels=%d", job_levels)) job_levels = 1;
    if (!$value$plusargs("half_res=%d", half_res)) half_res = 0;
    if (!$value$plusargs("disp=%d", disp_range)) disp_range = 64;
    if (!$value$plusargs("overlap=%d", overlap)) overlap = 0;
    if (!$value$plusargs("outer=%d", outer)) outer = 3;
    if (!$value$plusargs("tw0=%d", tile_widths[0])) tile_widths[0] = 64;
    if (!$value$plusargs("tw1=%d", tile_widths[1])) tile_widths[1] = 48;
    if (!$value$plusargs("tw2=%d", tile_widths[2])) tile_widths[2] = 40;
    if (!$value$plusargs("tw3=%d", tile_widths[3])) tile_widths[3] = 32;
    if (!$value$plusargs("tw4=%d", tile_widths[4])) tile_widths[4] = 16;
    // Chance in percent that a DMA takes a request or a write beat in a cycle
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 70;
    // Chance in percent that the store takes or sends a beat in a cycle
    if (!$value$plusargs("store=%d", store_percent)) store_percent = 60;
    // Largest read latency and write response delay in cycles
    if (!$value$plusargs("latency=%d", latency)) latency = 80;
    // Tile in whose sweep the engine is flushed, -1 for none
    if (!$value$plusargs("flush_tile=%d", flush_tile)) flush_tile = -1;
    if (!$value$plusargs("tiles=%d", tile_limit)) tile_limit = 100000;
    // Chance in percent that the next tile's release comes in a cycle
    if (!$value$plusargs("release=%d", release_percent)) release_percent = 25;
  end

  // ---------------------------------------------------------------------------
  // Job and scratch layout
  // ---------------------------------------------------------------------------
  job_desc_t desc;
  int        finest;
  int        coarsest;
  int        record_units;
  longint    vertical_offset  [NumLevels] [2];
  longint    horizontal_offset[NumLevels] [2];
  longint    seed_offset      [NumLevels];
  longint    scratch_total;

  function automatic int level_size(int size, int level);
    return (size + (1 << level) - 1) >> level;
  endfunction

  function automatic int tile_count(int size, int tile_size);
    if (size <= tile_size) return 1;
    return (size - overlap + (tile_size - overlap) - 1) / (tile_size - overlap);
  endfunction

  function automatic longint round_page(longint bytes);
    return (bytes + PageBytes - 1) / PageBytes * PageBytes;
  endfunction

  function automatic longint pad_row(longint bytes);
    return (bytes + 15) / 16 * 16;
  endfunction

  function automatic int tiles_x(int level);
    return tile_count(level_size(frame_width, level), tile_widths[level]);
  endfunction

  function automatic int tiles_y(int level);
    return tile_count(level_size(frame_height, level), TileHeight[level]);
  endfunction

  // Boundary buffers coarsest level first, parity 0 then 1, vertical then
  // horizontal; then the seed maps and the raw maps
  function automatic void scratch_layout();
    longint record_bytes;
    longint total;
    record_bytes = 16 * longint'(record_units);
    total        = 0;
    for (int level = coarsest; level >= finest; level--) begin
      longint vertical;
      longint horizontal;
      vertical = longint'(tiles_x(level) - 1) * tiles_y(level) * 2 * TileHeight[level] *
          record_bytes;
      horizontal = longint'(tiles_y(level) - 1) * tiles_x(level) * 2 * tile_widths[level] *
          record_bytes;
      for (int parity = 0; parity < 2; parity++) begin
        vertical_offset[level][parity] = total;
        total += round_page(vertical);
        horizontal_offset[level][parity] = total;
        total += round_page(horizontal);
      end
    end
    for (int level = finest + 1; level <= coarsest; level++) begin
      seed_offset[level] = total;
      total += round_page(
          pad_row(level_size(frame_width, level)) * level_size(frame_height, level)
      );
    end
    total += round_page(
        pad_row(2 * level_size(frame_width, finest)) * level_size(frame_height, finest)
    );
    total += round_page(
        pad_row(level_size(frame_width, finest)) * level_size(frame_height, finest)
    );
    scratch_total = total;
  endfunction

  function automatic int model_scratch_size();
    int regs[128];
    foreach (regs[i]) regs[i] = 0;
    regs[(12'h104-12'h100)/4] = frame_width | (frame_height << 16);
    regs[(12'h108-12'h100)/4] = algorithm | (job_levels << 4) | (half_res << 8) | (1 << 9);
    regs[(12'h10C-12'h100)/4] = disp_range | (4 << 8);
    regs[(12'h118-12'h100)/4] = 32'h11111;
    regs[(12'h11C-12'h100)/4] = tile_widths[0] | (tile_widths[1] << 16);
    regs[(12'h120-12'h100)/4] = tile_widths[2] | (tile_widths[3] << 16);
    regs[(12'h124-12'h100)/4] = tile_widths[4] | (overlap << 16);
    return dgv_dpi_scratch_size(regs);
  endfunction

  function automatic void make_job();
    desc            = '0;
    desc.width      = XWidth'(frame_width);
    desc.height     = YWidth'(frame_height);
    desc.algorithm  = algo_e'(algorithm);
    desc.levels     = LevelWidth'(job_levels);
    desc.half_res   = 1'(half_res);
    desc.median_en  = 1'b1;
    desc.disp_range = DispCntWidth'(disp_range);
    desc.iterations = IterWidth'(4);
    desc.overlap    = OverlapWidth'(overlap);
    for (int level = 0; level < NumLevels; level++) begin
      desc.outer[level]      = OuterWidth'(outer);
      desc.tile_width[level] = XWidth'(tile_widths[level]);
    end
    desc.scratch_base = (addr_t'(3) << 36) + addr_t'(PageBytes * $urandom_range(0, 1023));
    finest            = half_res;
    coarsest          = finest + ((algorithm == 2) ? job_levels - 1 : 0);
    record_units      = (disp_range + 1 + 7) / 8;
    scratch_layout();
    if (model_scratch_size() != int'(scratch_total)) begin
      fail($sformatf(
           "scratch layout of %0d bytes, the model has %0d", scratch_total, model_scratch_size()));
    end
  endfunction

  // Record j of tile border b, tile i along it, in a direction
  function automatic longint record_addr(int level, int parity, bit vertical, int border, int index,
                                         int direction, int position);
    longint base;
    int     count;
    int     length;
    base   = vertical ? vertical_offset[level][parity] : horizontal_offset[level][parity];
    count  = vertical ? tiles_y(level) : tiles_x(level);
    length = vertical ? TileHeight[level] : tile_widths[level];
    return longint'(desc.scratch_base) + base
         + ((longint'(border * count + index) * 2 + direction) * length + position)
         * 16 * record_units;
  endfunction

  // Read data of a beat address
  function automatic logic [AxiDataWidth-1:0] pattern(longint beat_addr);
    logic [AxiDataWidth-1:0] value;
    for (int word = 0; word < AxiDataWidth / 32; word++) begin
      value[32*word+:32] = 32'(beat_addr >> 4) * 32'h9E37_79B1 + 32'(word) * 32'h85EB_CA6B
                         + 32'(beat_addr >> 36);
    end
    return value;
  endfunction

  function automatic logic [SeedWidth-1:0] pattern_byte(longint byte_addr);
    logic [AxiDataWidth-1:0] beat;
    beat = pattern(byte_addr & ~longint'(15));
    return beat[8*(byte_addr%16)+:8];
  endfunction

  // ---------------------------------------------------------------------------
  // Tiles and what each one implies
  // ---------------------------------------------------------------------------
  typedef struct {
    logic                    side;
    int                      pos;
    int                      beat;
    logic [AxiDataWidth-1:0] data;
    int                      tile;
  } record_beat_t;

  typedef struct {
    int                                 col;
    int                                 rows;
    logic [SeedRows-1:0][SeedWidth-1:0] data;
    int                                 tile;
  } seed_beat_t;

  typedef struct {
    edge_e                   side;
    int                      pos;
    int                      beat;
    logic [AxiDataWidth-1:0] data;
    logic                    last;
  } export_beat_t;

  typedef struct {
    logic [AxiDataWidth-1:0] data;
    int                      tile;
    bit                      side_end;
  } write_expect_t;

  tile_cmd_t     commands         [$];
  record_beat_t  vertical_expect  [$];
  record_beat_t  horizontal_expect[$];
  seed_beat_t    seed_expect      [$];
  export_beat_t  export_plan      [$]       [$];
  write_expect_t write_expect     [longint] [$];
  int            reads_allowed    [longint];
  int            tile_stream_left [int];
  int            tile_writes_left [int];
  int            side_combinations[int];
  int            parities_seen    [2];
  int            planned          [4];

  // Each address remembers the first tile that reads it, which must be released first
  function automatic void allow_read(longint addr, int tile_index);
    if (!reads_allowed.exists(addr)) reads_allowed[addr] = tile_index;
  endfunction

  function automatic void span(int size, int tile_size, int index, output int start,
                               output int extent);
    start  = index * (tile_size - overlap);
    extent = (tile_size < size - start) ? tile_size : size - start;
  endfunction

  function automatic int min_int(int a, int b);
    return (a < b) ? a : b;
  endfunction

  // Expected streams, reads and writes of one tile
  function automatic void plan_tile(int tile_index, tile_cmd_t cmd);
    int level;
    int import_parity;
    int export_parity;
    int tx;
    int ty;
    int rows;
    int cols;
    int combination;
    level                        = int'(cmd.level);
    tx                           = int'(cmd.tile_col);
    ty                           = int'(cmd.tile_row);
    rows                         = int'(cmd.rows);
    cols                         = int'(cmd.cols);
    import_parity                = (int'(cmd.outer_iter) + 1) % 2;
    export_parity                = int'(cmd.outer_iter) % 2;
    tile_stream_left[tile_index] = 0;
    tile_writes_left[tile_index] = 0;
    combination                  = 0;
    for (int side = 0; side < NumEdges; side++) begin
      combination = combination * 3 + int'(cmd.side[side]);
    end
    side_combinations[combination]++;

    // Vertical imports: west then east
    for (int side = 0; side < 2; side++) begin
      edge_e edge_name;
      int    border;
      int    direction;
      edge_name = (side == 0) ? EdgeWest : EdgeEast;
      border    = (side == 0) ? tx - 1 : tx;
      direction = side;
      if (cmd.side[edge_name] != SideImport) continue;
      parities_seen[import_parity]++;
      for (int pos = 0; pos < rows; pos++) begin
        for (int beat = 0; beat < record_units; beat++) begin
          longint addr;
          addr = record_addr(level, import_parity, 1'b1, border, ty, direction, pos) + 16 * beat;
          allow_read(addr, tile_index);
          vertical_expect.push_back('{side[0], pos, beat, pattern(addr), tile_index});
          planned[0]++;
          tile_stream_left[tile_index]++;
        end
      end
    end

    // Horizontal imports: north then south for each column
    for (int col = 0; col < cols; col++) begin
      for (int side = 0; side < 2; side++) begin
        edge_e edge_name;
        int    border;
        edge_name = (side == 0) ? EdgeNorth : EdgeSouth;
        border    = (side == 0) ? ty - 1 : ty;
        if (cmd.side[edge_name] != SideImport) continue;
        for (int beat = 0; beat < record_units; beat++) begin
          longint addr;
          addr = record_addr(level, import_parity, 1'b0, border, tx, side, col) + 16 * beat;
          allow_read(addr, tile_index);
          horizontal_expect.push_back('{side[0], col, beat, pattern(addr), tile_index});
          planned[1]++;
          tile_stream_left[tile_index]++;
        end
      end
    end

    // Parent seeds of the tile and its outside neighbours
    if (cmd.seeded) begin
      int     width;
      int     height;
      int     first_col;
      int     last_col;
      int     first_row;
      int     last_row;
      longint stride;
      longint base;
      width     = int'(cmd.level_width);
      height    = int'(cmd.level_height);
      first_col = ((cmd.x0 == 0) ? 0 : int'(cmd.x0) - 1) / 2;
      last_col  = min_int(int'(cmd.x0) + cols, width - 1) / 2;
      first_row = ((cmd.y0 == 0) ? 0 : int'(cmd.y0) - 1) / 2;
      last_row  = min_int(int'(cmd.y0) + rows, height - 1) / 2;
      stride    = pad_row((width + 1) / 2);
      base      = longint'(desc.scratch_base) + seed_offset[level+1];
      for (int row = first_row; row <= last_row; row++) begin
        for (int chunk = first_col / 16; chunk <= last_col / 16; chunk++) begin
          allow_read(base + row * stride + 16 * chunk, tile_index);
        end
      end
      for (int col = first_col; col <= last_col; col++) begin
        seed_beat_t expected;
        expected.col  = col;
        expected.rows = last_row - first_row + 1;
        expected.tile = tile_index;
        expected.data = '0;
        for (int row = 0; row < expected.rows; row++) begin
          expected.data[row] = pattern_byte(base + (first_row + row) * stride + col);
        end
        seed_expect.push_back(expected);
        planned[2]++;
        tile_stream_left[tile_index]++;
      end
    end

    // Exports, records of the sides in a random interleaving
    begin
      export_beat_t plan        [       $];
      int           records_left[NumEdges];
      longint       side_base   [NumEdges];
      int           sides_open;
      sides_open = 0;
      for (int side = 0; side < NumEdges; side++) begin
        bit vertical;
        int border;
        int index;
        int direction;
        records_left[side] = 0;
        if (cmd.out_kind != OutNone || cmd.side[side] == SideZero) continue;
        vertical = (side == EdgeEast) || (side == EdgeWest);
        border    = (side == EdgeNorth) ? ty - 1 : (side == EdgeSouth) ? ty
                  : (side == EdgeEast) ? tx : tx - 1;
        index = vertical ? ty : tx;
        direction = (side == EdgeNorth || side == EdgeWest) ? 1 : 0;
        records_left[side] = vertical ? rows : cols;
        side_base[side] = record_addr(level, export_parity, vertical, border, index, direction, 0);
        sides_open++;
        parities_seen[export_parity]++;
      end
      while (sides_open != 0) begin
        int side;
        int pos;
        int total;
        do side = $urandom_range(0, NumEdges - 1); while (records_left[side] == 0);
        total = ((side == EdgeEast) || (side == EdgeWest)) ? rows : cols;
        pos   = total - records_left[side];
        for (int beat = 0; beat < record_units; beat++) begin
          export_beat_t beat_out;
          longint       addr;
          beat_out.side = edge_e'(side);
          beat_out.pos  = pos;
          beat_out.beat = beat;
          beat_out.data = {$urandom(), $urandom(), $urandom(), $urandom()};
          beat_out.last = (records_left[side] == 1) && (beat == record_units - 1);
          addr          = side_base[side] + (longint'(pos) * record_units + beat) * 16;
          write_expect[addr].push_back('{beat_out.data, tile_index, beat_out.last});
          tile_writes_left[tile_index]++;
          planned[3]++;
          plan.push_back(beat_out);
        end
        records_left[side]--;
        if (records_left[side] == 0) sides_open--;
      end
      export_plan.push_back(plan);
    end
  endfunction

  // Tiles in the scheduler's order, with the scheduler's side sources
  function automatic void make_tiles();
    for (int level = coarsest; level >= finest; level--) begin
      int width;
      int height;
      int nx;
      int ny;
      width  = level_size(frame_width, level);
      height = level_size(frame_height, level);
      nx     = tiles_x(level);
      ny     = tiles_y(level);
      for (int iteration = 1; iteration <= outer; iteration++) begin
        for (int ty = 0; ty < ny; ty++) begin
          for (int tx = 0; tx < nx; tx++) begin
            tile_cmd_t cmd;
            int        x0;
            int        y0;
            int        cols;
            int        rows;
            side_e     inner;
            span(width, tile_widths[level], tx, x0, cols);
            span(height, TileHeight[level], ty, y0, rows);
            inner = (iteration == 1) ? SideInit : SideImport;
            cmd = '0;
            cmd.level = LevelWidth'(level);
            cmd.x0 = XWidth'(x0);
            cmd.y0 = YWidth'(y0);
            cmd.cols = XWidth'(cols);
            cmd.rows = (RowWidth + 1)'(rows);
            cmd.level_width = XWidth'(width);
            cmd.level_height = YWidth'(height);
            cmd.side[EdgeNorth] = (ty == 0) ? SideZero : inner;
            cmd.side[EdgeSouth] = (ty == ny - 1) ? SideZero : inner;
            cmd.side[EdgeWest] = (tx == 0) ? SideZero : inner;
            cmd.side[EdgeEast] = (tx == nx - 1) ? SideZero : inner;
            cmd.seeded = (algorithm == 2) && (level != coarsest);
            cmd.outer_iter = OuterWidth'(iteration);
            cmd.out_kind = (iteration < outer) ? OutNone : (level == finest) ? OutMaps : OutSeed;
            cmd.tile_col = XWidth'(tx);
            cmd.tile_row = YWidth'(ty);
            if (commands.size() < tile_limit) commands.push_back(cmd);
          end
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Read DMA
  // ---------------------------------------------------------------------------
  typedef struct {
    longint              addr;
    int                  beats;
    int                  sent;
    logic [TagWidth-1:0] tag;
    longint              ready_at;
  } read_t;

  read_t reads[$];
  int    reads_issued;

  initial begin
    rd.req_ready  = 1'b0;
    rd.data_valid = 1'b0;
    rd.data       = '0;
    rd.data_last  = 1'b0;
    rd.data_tag   = '0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reads.delete();
      rd.req_ready  <= 1'b0;
      rd.data_valid <= 1'b0;
    end else begin
      if (rd.req_valid && rd.req_ready) begin
        read_t  request;
        longint last_byte;
        request.addr     = longint'(rd.req_addr);
        request.beats    = int'(rd.req_beats);
        request.sent     = 0;
        request.tag      = rd.req_tag;
        request.ready_at = cycle + longint'($urandom_range(4, latency));
        last_byte        = request.addr + 16 * request.beats - 1;
        if (request.beats < 1 || request.beats > MaxBurstBeats || request.addr % 16 != 0
            || request.addr / PageBytes != last_byte / PageBytes) begin
          fail($sformatf("read request at %h of %0d beats", request.addr, request.beats));
        end
        for (int beat = 0; beat < request.beats; beat++) begin
          if (!reads_allowed.exists(request.addr + 16 * beat)) begin
            fail($sformatf("read of %h, which no tile implies", request.addr + 16 * beat));
          end else if (reads_allowed[request.addr+16*beat] >= released) begin
            fail($sformatf(
                 "read of %h before the release of tile %0d",
                 request.addr + 16 * beat,
                 reads_allowed[request.addr+16*beat]
                 ));
          end
        end
        foreach (reads[index]) begin
          if (reads[index].tag == request.tag) fail($sformatf("read tag %h in use", request.tag));
        end
        reads.push_back(request);
        reads_issued++;
      end
      rd.req_ready <= (reads.size() < MaxReadsInFlight - 1) && ($urandom_range(
          0, 99
      ) < ready_percent);

      // One beat per cycle from any request whose latency has passed
      rd.data_valid <= 1'b0;
      begin
        automatic int ready_list[$];
        foreach (reads[index]) if (reads[index].ready_at <= cycle) ready_list.push_back(index);
        if (ready_list.size() != 0) begin
          int     pick;
          longint addr;
          pick = ready_list[$urandom_range(0, ready_list.size()-1)];
          addr = reads[pick].addr + 16 * reads[pick].sent;
          rd.data_valid <= 1'b1;
          rd.data       <= pattern(addr);
          rd.data_tag   <= reads[pick].tag;
          reads[pick].sent++;
          rd.data_last <= reads[pick].sent == reads[pick].beats;
          if (reads[pick].sent == reads[pick].beats) reads.delete(pick);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write DMA
  // ---------------------------------------------------------------------------
  typedef struct {
    longint              addr;
    int                  beats;
    int                  received;
    logic [TagWidth-1:0] tag;
    longint              ready_at;
    int                  tile;
    bit                  side_end;
  } write_t;

  write_t writes        [$];
  write_t answers       [$];
  int     writes_issued;
  int     write_beats;
  int     short_bursts;

  initial begin
    wr.req_ready  = 1'b0;
    wr.data_ready = 1'b0;
    wr.done_valid = 1'b0;
    wr.done_tag   = '0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      writes.delete();
      answers.delete();
      wr.req_ready  <= 1'b0;
      wr.data_ready <= 1'b0;
      wr.done_valid <= 1'b0;
    end else begin
      if (wr.req_valid && wr.req_ready) begin
        write_t request;
        longint last_byte;
        request.addr     = longint'(wr.req_addr);
        request.beats    = int'(wr.req_beats);
        request.received = 0;
        request.tag      = wr.req_tag;
        request.tile     = -1;
        request.side_end = 0;
        last_byte        = request.addr + 16 * request.beats - 1;
        if (request.beats < 1 || request.beats > MaxBurstBeats || request.addr % 16 != 0
            || request.addr / PageBytes != last_byte / PageBytes) begin
          fail($sformatf("write request at %h of %0d beats", request.addr, request.beats));
        end
        writes.push_back(request);
        writes_issued++;
      end
      if (wr.data_valid && wr.data_ready) begin
        if (writes.size() == 0) begin
          fail("write beat before its request");
        end else begin
          longint addr;
          addr = writes[0].addr + 16 * writes[0].received;
          if (wr.strb != '1) fail($sformatf("write beat at %h with strobes %h", addr, wr.strb));
          if (!write_expect.exists(addr) || write_expect[addr].size() == 0) begin
            fail($sformatf("write of %h, which no tile exports to", addr));
          end else begin
            write_expect_t expected;
            expected = write_expect[addr].pop_front();
            if (expected.data != wr.data) begin
              fail($sformatf("write of %h: %h, expected %h", addr, wr.data, expected.data));
            end
            if (writes[0].tile < 0) writes[0].tile = expected.tile;
            if (expected.tile >= released) begin
              fail($sformatf("write of %h before the release of tile %0d", addr, expected.tile));
            end
            writes[0].side_end = expected.side_end;
            if (writes[0].tile != expected.tile) fail("one burst holds the exports of two tiles");
          end
          writes[0].received++;
          if (wr.data_last != (writes[0].received == writes[0].beats)) begin
            fail("write data_last does not close the request");
          end
          if (writes[0].received == writes[0].beats) begin
            write_t done;
            done = writes.pop_front();

            // Only the end of a side or of a 4 KB page may cut a burst below four beats
            write_beats += done.beats;
            if (done.beats < 4 && !done.side_end && (done.addr + 16 * done.beats) % PageBytes != 0)
            begin
              short_bursts++;
              fail($sformatf(
                   "export burst at %h of %0d beats ends neither its side nor a page",
                   done.addr,
                   done.beats
                   ));
            end
            done.ready_at = cycle + longint'($urandom_range(1, latency));
            if (answers.size() != 0 && answers[$].ready_at > done.ready_at) begin
              done.ready_at = answers[$].ready_at;
            end
            answers.push_back(done);
          end
        end
      end
      wr.req_ready  <= $urandom_range(0, 99) < ready_percent;
      wr.data_ready <= $urandom_range(0, 99) < ready_percent;

      wr.done_valid <= 1'b0;
      if (answers.size() != 0 && answers[0].ready_at <= cycle) begin
        write_t done;
        done = answers.pop_front();
        if (!tile.flush) tile_writes_left[done.tile] -= done.beats;
        wr.done_valid <= 1'b1;
        wr.done_tag   <= done.tag;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Store side
  // ---------------------------------------------------------------------------
  int issued;
  int exports_tile;
  int exports_beat;

  initial begin
    bnd.vert_ready  = 1'b0;
    bnd.horiz_ready = 1'b0;
    bnd.seed_ready  = 1'b0;
    bnd.exp_valid   = 1'b0;
    bnd.exp_side    = EdgeNorth;
    bnd.exp_pos     = '0;
    bnd.exp_beat    = '0;
    bnd.exp_data    = '0;
    bnd.exp_last    = 1'b0;
  end

  function automatic void check_record(string name, logic side, int pos, int beat,
                                       logic [AxiDataWidth-1:0] data, ref record_beat_t queue[$]);
    record_beat_t expected;
    if (queue.size() == 0) begin
      fail($sformatf("%s beat that no tile implies", name));
      return;
    end
    expected = queue.pop_front();
    if (side != expected.side || pos != expected.pos || beat != expected.beat
        || data != expected.data) begin
      fail($sformatf(
           "%s beat side %0d pos %0d beat %0d, expected side %0d pos %0d beat %0d%s",
           name,
           side,
           pos,
           beat,
           expected.side,
           expected.pos,
           expected.beat,
           (data != expected.data) ? " with other data" : ""
           ));
    end
    tile_stream_left[expected.tile]--;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      bnd.vert_ready  <= 1'b0;
      bnd.horiz_ready <= 1'b0;
      bnd.seed_ready  <= 1'b0;
      bnd.exp_valid   <= 1'b0;
    end else if (tile.flush) begin
      bnd.exp_valid <= 1'b0;
    end else begin
      if (bnd.vert_valid && bnd.vert_ready) begin
        check_record("vertical", bnd.vert_side, int'(bnd.vert_pos), int'(bnd.vert_beat),
                     bnd.vert_data, vertical_expect);
      end
      if (bnd.horiz_valid && bnd.horiz_ready) begin
        check_record("horizontal", bnd.horiz_side, int'(bnd.horiz_pos), int'(bnd.horiz_beat),
                     bnd.horiz_data, horizontal_expect);
      end
      if (bnd.seed_valid && bnd.seed_ready) begin
        if (seed_expect.size() == 0) begin
          fail("seed column that no tile implies");
        end else begin
          seed_beat_t expected;
          expected = seed_expect.pop_front();
          if (int'(bnd.seed_col) != expected.col) begin
            fail($sformatf("seed column %0d, expected %0d", bnd.seed_col, expected.col));
          end
          for (int row = 0; row < expected.rows; row++) begin
            if (bnd.seed_data[row] != expected.data[row]) begin
              fail($sformatf(
                   "seed of column %0d row %0d: %h, expected %h",
                   expected.col,
                   row,
                   bnd.seed_data[row],
                   expected.data[row]
                   ));
            end
          end
          tile_stream_left[expected.tile]--;
        end
      end
      bnd.vert_ready  <= $urandom_range(0, 99) < store_percent;
      bnd.horiz_ready <= $urandom_range(0, 99) < store_percent;
      bnd.seed_ready  <= $urandom_range(0, 99) < store_percent;

      // Export beats of each tile once it has been issued
      if (bnd.exp_valid && bnd.exp_ready) begin
        exports_beat++;
        if (exports_beat == export_plan[exports_tile].size()) begin
          exports_tile++;
          exports_beat = 0;
        end
      end
      if (!bnd.exp_valid || bnd.exp_ready) begin
        bnd.exp_valid <= 1'b0;
        while (exports_tile < issued && exports_tile < export_plan.size()
               && export_plan[exports_tile].size() == 0) begin
          exports_tile++;
        end
        if (exports_tile < issued && exports_tile < export_plan.size() && $urandom_range(
                0, 99
            ) < store_percent) begin
          export_beat_t beat;
          beat = export_plan[exports_tile][exports_beat];
          bnd.exp_valid <= 1'b1;
          bnd.exp_side  <= beat.side;
          bnd.exp_pos   <= XWidth'(beat.pos);
          bnd.exp_beat  <= 5'(beat.beat);
          bnd.exp_data  <= beat.data;
          bnd.exp_last  <= beat.last;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tile commands and completion
  // ---------------------------------------------------------------------------
  int completed;

  // One release per command in command order, at most one command ahead of
  // the commands taken, as the engine's command queue allows
  initial tile.proceed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n || tile.flush) begin
      tile.proceed <= 1'b0;
      released     <= issued;
    end else begin
      tile.proceed <= 1'b0;
      if (released < commands.size() && released <= issued && $urandom_range(
              0, 99
          ) < release_percent) begin
        tile.proceed <= 1'b1;
        released     <= released + 1;
      end
    end
  end

  initial begin
    tile.cmd_valid = 1'b0;
    tile.cmd       = '0;
    tile.flush     = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n || tile.flush) begin
      tile.cmd_valid <= 1'b0;
      // Tiles in flight at a flush are dropped without completion
      completed      <= issued;
    end else begin
      int next;
      next = issued + ((tile.cmd_valid && tile.cmd_ready) ? 1 : 0);
      issued <= next;
      if (!tile.cmd_valid || tile.cmd_ready) begin
        tile.cmd_valid <= 1'b0;
        if (next < commands.size() && $urandom_range(0, 3) != 0) begin
          tile.cmd_valid <= 1'b1;
          tile.cmd       <= commands[next];
        end
      end
      if (tile.done) begin
        if (completed >= issued) begin
          fail("tile done without a tile");
        end else begin
          if (tile_stream_left[completed] != 0) begin
            fail($sformatf(
                 "tile %0d done with %0d stream beats left", completed, tile_stream_left[completed]
                 ));
          end
          if (tile_writes_left[completed] != 0) begin
            fail($sformatf(
                 "tile %0d done with %0d export beats not answered",
                 completed,
                 tile_writes_left[completed]
                 ));
          end
        end
        completed <= completed + 1;
      end
    end
  end

  // Flush a while into a tile, then drop what the flushed tiles implied and
  // go on with the next tile
  task automatic flush_engine();
    int wait_cycles;
    wait_cycles = $urandom_range(50, 400);
    repeat (wait_cycles) @(posedge clk);
    $display("flush at cycle %0d with %0d tiles issued, %0d done", cycle, issued, completed);
    tile.flush <= 1'b1;
    @(posedge clk);
    while (!tile.idle || reads.size() != 0 || answers.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    writes.delete();
    vertical_expect.delete();
    horizontal_expect.delete();
    seed_expect.delete();
    write_expect.delete();
    // Tiles after the flush are planned afresh
    exports_tile = issued;
    exports_beat = 0;
    while (export_plan.size() > issued) void'(export_plan.pop_back());
    for (int index = issued; index < commands.size(); index++) plan_tile(index, commands[index]);
    tile.flush <= 1'b0;
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    errors       = 0;
    issued       = 0;
    completed    = 0;
    exports_tile = 0;
    exports_beat = 0;
    rst_n        = 1'b0;
    make_job();
    tile.desc = desc;
    make_tiles();
    for (int index = 0; index < commands.size(); index++) plan_tile(index, commands[index]);
    $display(
        "job %0dx%0d algorithm %0d levels %0d..%0d L %0d OV %0d: %0d tiles, %0d bytes of scratch",
        frame_width, frame_height, algorithm, finest, coarsest, disp_range, overlap,
        commands.size(), scratch_total);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    if (flush_tile >= 0) begin
      wait (issued > flush_tile);
      flush_engine();
    end
    wait (completed == commands.size());
    repeat (20) @(posedge clk);

    if (!tile.idle) fail("unit not idle after the last tile");
    if (vertical_expect.size() != 0)
      fail($sformatf("%0d vertical beats never sent", vertical_expect.size()));
    if (horizontal_expect.size() != 0) begin
      fail($sformatf("%0d horizontal beats never sent", horizontal_expect.size()));
    end
    if (seed_expect.size() != 0) fail($sformatf("%0d seed columns never sent", seed_expect.size()));
    foreach (write_expect[addr]) begin
      if (write_expect[addr].size() != 0) fail($sformatf("export to %h never written", addr));
    end
    if (parities_seen[0] == 0 || parities_seen[1] == 0) begin
      $display("boundary buffers of one parity only");
    end
    $display("%0d tiles, %0d reads, %0d writes, %0d side combinations, %0d cycles",
             commands.size(), reads_issued, writes_issued, side_combinations.num(), cycle);
    $display("%0d vertical and %0d horizontal import beats, %0d seed columns, %0d export beats",
             planned[0], planned[1], planned[2], planned[3]);
    if (writes_issued > 0) begin
      $display("export bursts: %0d, %0.2f beats on average, %0d short", writes_issued,
               real'(write_beats) / real'(writes_issued), short_bursts);
    end
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // A tile that takes this long has stopped
  initial begin
    int last_completed;
    last_completed = -1;
    forever begin
      repeat (StallCycles) @(posedge clk);
      if (completed == last_completed && completed < commands.size()) begin
        $display("%0d tiles issued, %0d done; %0d vertical, %0d horizontal, %0d seed beats due",
                 issued, completed, vertical_expect.size(), horizontal_expect.size(),
                 seed_expect.size());
        $display("exports at tile %0d beat %0d, %0d reads and %0d writes open", exports_tile,
                 exports_beat, reads.size(), writes.size() + answers.size());
        $fatal(1, "no tile done in %0d cycles", StallCycles);
      end
      last_completed = completed;
    end
  end

  // Cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

endmodule
