// =============================================================================
// tb_select.sv  Unit testbench of disparity selection
// =============================================================================

// Tiles are swept as the engine would: zigzags of one node per row in the
// order of the sliding window, with the final nodes of the core marked in the
// belief info. The testbench plays the write DMA, keeps written bytes in a
// memory model once their response has gone back, and checks every core node
// of a tile against the reference model when the tile is done.
module tb_select;
  import dgv_pkg::*;

  import "DPI-C" function void dgv_dpi_select(
    input int disp_range,
    input int conf_scale,
    input int x_full,
    input int belief[128],
    output int disp,
    output int conf,
    output int seed
  );
  import "DPI-C" function int dgv_dpi_scratch_size(input int regs[128]);

  localparam int WatchdogCycles = 5_000_000;
  localparam int ModelDisp = 128;
  localparam int TagWidth = 8;
  localparam int MaxErrorsShown = 20;
  localparam longint PageBytes = 4096;
  localparam int RangeList[4] = '{16, 17, 64, 128};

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
  dgv_belief_if beliefs ();
  dgv_wr_if #(.TagWidth(TagWidth)) map_wr ();

  dgv_select u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .tile  (tile),
      .belief(beliefs),
      .map_wr(map_wr)
  );

  function automatic void fail(string text);
    if (errors < MaxErrorsShown) $error("%s", text);
    errors++;
  endfunction

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  int tiles;
  int ready_percent;
  int response_delay;
  int zigzag_slack;
  int reset_pulses;

  initial begin
    if (!$value$plusargs("tiles=%d", tiles)) tiles = 24;
    // Chance that the write port takes a request or beat in a cycle
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 70;
    // Largest write response delay in cycles
    if (!$value$plusargs("response_delay=%d", response_delay)) response_delay = 60;
    // Largest extra gap between zigzags; 0 runs them at 2L + 4
    if (!$value$plusargs("zigzag_slack=%d", zigzag_slack)) zigzag_slack = 8;
    // One-cycle resets in the middle of a job, each just after a zigzag
    if (!$value$plusargs("reset_pulses=%d", reset_pulses)) reset_pulses = 0;
  end

  // ---------------------------------------------------------------------------
  // Write port and memory
  // ---------------------------------------------------------------------------
  // Bytes become visible in the memory when their write response is given
  typedef struct {
    longint addr;
    int     beats;
    int     received;
    longint ready_at;
  } request_t;

  typedef struct {
    longint addr;
    byte    value;
  } write_byte_t;

  byte unsigned                               memory           [longint];
  request_t                                   requests         [$];
  logic         [AxiDataWidth+AxiStrbWidth:0] beats_in         [$];
  request_t                                   completed        [$];
  write_byte_t                                completed_bytes  [$]       [$];
  write_byte_t                                collecting       [$];
  int                                         writes_requested;
  int                                         writes_answered;

  always @(negedge clk) begin
    map_wr.req_ready  <= rst_n && ($urandom_range(0, 99) < ready_percent);
    map_wr.data_ready <= rst_n && ($urandom_range(0, 99) < ready_percent);
  end

  initial begin
    map_wr.done_valid = 1'b0;
    map_wr.done_tag   = '0;
    forever begin
      @(posedge clk);
      if (rst_n && !tile.flush && map_wr.req_valid && map_wr.req_ready) begin
        request_t request;
        longint   last_byte;
        request.addr     = longint'(map_wr.req_addr);
        request.beats    = int'(map_wr.req_beats);
        request.received = 0;
        request.ready_at = 0;
        last_byte        = request.addr + 16 * request.beats - 1;
        if (request.beats < 1 || request.beats > MaxBurstBeats || request.addr[3:0] != 0
            || request.addr / PageBytes != last_byte / PageBytes) begin
          fail($sformatf("write request at %h of %0d beats", request.addr, request.beats));
        end
        requests.push_back(request);
        writes_requested++;
      end
      if (rst_n && !tile.flush && map_wr.data_valid && map_wr.data_ready) begin
        beats_in.push_back({map_wr.data_last, map_wr.data, map_wr.strb});
      end

      // Match beats to requests in order
      while (requests.size() != 0 && beats_in.size() != 0) begin
        logic [AxiDataWidth+AxiStrbWidth:0] beat;
        logic [           AxiDataWidth-1:0] beat_data;
        logic [           AxiStrbWidth-1:0] beat_strb;
        logic                               beat_last;
        beat = beats_in.pop_front();
        {beat_last, beat_data, beat_strb} = beat;
        for (int b = 0; b < AxiStrbWidth; b++) begin
          if (beat_strb[b]) begin
            collecting.push_back(
                '{requests[0].addr + longint'(16 * requests[0].received) + longint'(b),
                beat_data[8*b+:8]});
          end
        end
        requests[0].received++;
        if (beat_last != (requests[0].received == requests[0].beats)) begin
          fail("data_last does not close the request");
        end
        if (requests[0].received == requests[0].beats) begin
          request_t done_request;
          done_request          = requests.pop_front();
          done_request.ready_at = cycle + longint'($urandom_range(1, response_delay));
          completed.push_back(done_request);
          completed_bytes.push_back(collecting);
          collecting.delete();
        end
      end

      // Responses in request order
      @(negedge clk);
      map_wr.done_valid = 1'b0;
      if (completed.size() != 0 && completed[0].ready_at <= cycle) begin
        write_byte_t written[$];
        void'(completed.pop_front());
        written = completed_bytes.pop_front();
        foreach (written[index]) begin
          if (memory.exists(written[index].addr)) begin
            fail($sformatf("byte at %h written twice", written[index].addr));
          end
          memory[written[index].addr] = written[index].value;
        end
        map_wr.done_valid = 1'b1;
        writes_answered++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job descriptors and the scratch layout
  // ---------------------------------------------------------------------------
  job_desc_t desc;

  function automatic int tile_count(int size, int tile_size, int overlap);
    if (size <= tile_size) return 1;
    return (size - overlap + (tile_size - overlap) - 1) / (tile_size - overlap);
  endfunction

  function automatic longint round_page(longint bytes);
    return (bytes + PageBytes - 1) / PageBytes * PageBytes;
  endfunction

  function automatic longint pad_row(longint bytes);
    return (bytes + 15) / 16 * 16;
  endfunction

  function automatic int level_size(int size, int level);
    return (size + (1 << level) - 1) >> level;
  endfunction

  // Offsets of the seed maps and the raw maps in the scratch area, in the
  // order of the memory format; the total is checked against the model
  longint seed_offset[NumLevels];
  longint raw_disp_offset;
  longint raw_conf_offset;
  longint scratch_total;

  function automatic void scratch_layout();
    int     finest;
    int     count;
    int     record_units;
    longint record_bytes;
    longint total;
    finest       = int'(desc.half_res);
    count        = (desc.algorithm == AlgoHierarchical) ? int'(desc.levels) : 1;
    record_units = (int'(desc.disp_range) + 1 + 7) / 8;
    record_bytes = 16 * longint'(record_units);
    total        = 0;
    if (desc.algorithm != AlgoBlock) begin
      for (int level = finest; level < finest + count; level++) begin
        int     nx;
        int     ny;
        longint vertical;
        longint horizontal;
        nx = tile_count(level_size(int'(desc.width), level), int'(desc.tile_width[level]),
                        int'(desc.overlap));
        ny =
            tile_count(level_size(int'(desc.height), level), TileHeight[level], int'(desc.overlap));
        vertical   = (longint'(nx) - 1) * longint'(ny) * longint'(2 * TileHeight[level]) * record_bytes;
        horizontal = (longint'(ny) - 1) * longint'(nx) * longint'(2 * int'(desc.tile_width[level])) * record_bytes;
        total += 2 * (round_page(vertical) + round_page(horizontal));
      end
    end
    for (int level = finest + 1; level < finest + count; level++) begin
      seed_offset[level] = total;
      total += round_page(
          pad_row(
              longint'(level_size(int'(desc.width), level))
          ) * longint'(level_size(
              int'(desc.height), level))
      );
    end
    raw_disp_offset = total;
    total += round_page(
        pad_row(
            longint'(2 * level_size(int'(desc.width), finest))
        ) * longint'(level_size(
            int'(desc.height), finest))
    );
    raw_conf_offset = total;
    total += round_page(
        pad_row(
            longint'(level_size(int'(desc.width), finest))
        ) * longint'(level_size(
            int'(desc.height), finest))
    );
    scratch_total = total;
  endfunction

  // Register image of the descriptor fields the layout reads
  function automatic int check_layout_against_model();
    int regs  [128];
    int index;
    foreach (regs[i]) regs[i] = 0;
    regs[(12'h104-12'h100)/4] = int'(desc.width) | (int'(desc.height) << 16);
    regs[(12'h108 - 12'h100) / 4] = int'(desc.algorithm) | (int'(desc.levels) << 4)
                                  | (int'(desc.half_res) << 8) | (1 << 9);
    regs[(12'h10C-12'h100)/4] = int'(desc.disp_range) | (4 << 8);
    regs[(12'h11C-12'h100)/4] = int'(desc.tile_width[0]) | (int'(desc.tile_width[1]) << 16);
    regs[(12'h120-12'h100)/4] = int'(desc.tile_width[2]) | (int'(desc.tile_width[3]) << 16);
    regs[(12'h124-12'h100)/4] = int'(desc.tile_width[4]) | (int'(desc.overlap) << 16);
    index = dgv_dpi_scratch_size(regs);
    return index;
  endfunction

  // A job with random bases and strides. Hierarchical and tile-based jobs
  // exercise the scratch layout.
  task automatic make_job(input logic [DispCntWidth-1:0] range, input logic half_res,
                          input algo_e algorithm, input logic [LevelWidth-1:0] levels);
    logic [XWidth-1:0] width;
    width = XWidth'($urandom_range(64, 700));
    desc = '0;
    desc.width = width;
    desc.height = YWidth'($urandom_range(32, 300));
    desc.algorithm = algorithm;
    desc.levels = levels;
    desc.half_res = half_res;
    desc.disp_range = range;
    desc.iterations = IterWidth'(4);
    desc.conf_scale = ConfWidth'(($urandom_range(0, 3) == 0) ? 255 : $urandom_range(0, 255));
    // OV below half the tile height of every level run
    desc.overlap =
        OverlapWidth'(2 * $urandom_range(0, (int'(half_res) + int'(levels) > 4) ? 1 : 3));
    for (int level = 0; level < NumLevels; level++) begin
      desc.tile_width[level] = XWidth'(2 * $urandom_range(8, 64));
    end
    desc.disp_base = (addr_t'($urandom_range(0, 31)) << 32) + addr_t'(16 * $urandom_range(0, 4095));
    desc.conf_base = (addr_t'($urandom_range(0, 31)) << 32) +
        addr_t'(16 * $urandom_range(0, 4095)) + (addr_t'(1) << 37);
    desc.scratch_base = (addr_t'(1) << 39) + addr_t'(4096 * $urandom_range(0, 255));
    desc.disp_stride =
        StrideWidth'(pad_row(2 * longint'(width)) + longint'(16 * $urandom_range(0, 3)));
    desc.conf_stride = StrideWidth'(pad_row(longint'(width)) + longint'(16 * $urandom_range(0, 3)));
    tile.desc = desc;
    scratch_layout();
    if (check_layout_against_model() != int'(scratch_total)) begin
      fail($sformatf(
           "scratch layout of %0d bytes, the model has %0d",
           scratch_total,
           check_layout_against_model()
           ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tiles and expected maps
  // ---------------------------------------------------------------------------
  typedef struct {
    tile_cmd_t cmd;
    int        iterations;
    int        belief_kind;
  } tile_t;

  // Tiles of the job being run, and the tile being swept
  tile_cmd_t job_tiles      [$];
  tile_cmd_t current;
  int        sweep_index;

  // Signals the testbench only drives or passes on
  logic      unused_signals;
  assign unused_signals = ^{current, tile.updates, map_wr.req_tag};

  // Expected bytes of the job, and the addresses of each of its tiles
  byte unsigned expected     [longint];
  longint       tile_bytes   [int]     [$];
  int           tiles_done;
  int           dones_seen;
  int           flushes_done;

  function automatic void expect_byte(longint addr, logic [7:0] value);
    if (expected.exists(addr)) begin
      fail($sformatf(
           "two nodes map to %h (tile %0d, level %0d, kind %0d)",
           addr,
           sweep_index,
           current.level,
           current.out_kind
           ));
    end
    expected[addr] = value;
    tile_bytes[sweep_index].push_back(addr);
  endfunction

  initial begin
    dones_seen = 0;
    forever begin
      @(posedge clk);
      if (rst_n && tile.done) dones_seen++;
    end
  end
  int nodes_checked;

  function automatic int pick_belief(int kind, int d, int range, int centre, int spread);
    int value;
    case (kind)
      1: return 1000;
      2: begin
        value = 40 * (d - centre) * (d - centre) + $urandom_range(0, spread);
        return (value > 32767) ? 32767 : value;
      end
      3: return ($urandom_range(0, 1) == 1) ? 32767 : -32768;
      4: return (d == 0 || d == range - 1) ? -500 : $urandom_range(0, 1000);
      5: return $urandom_range(0, 3) * 100 - 20000;
      default: return $urandom_range(0, 65535) - 32768;
    endcase
  endfunction

  // Where a node's bytes go, by output kind
  function automatic void expect_node(out_kind_e out_kind, int level, int x, int y,
                                      int belief_values[128]);
    int     disp;
    int     conf;
    int     seed;
    longint addr;
    longint row;
    dgv_dpi_select(int'(desc.disp_range), int'(desc.conf_scale), x << int'(desc.half_res),
                   belief_values, disp, conf, seed);
    if ((disp >> 16) != 0 || (conf >> 8) != 0 || (seed >> 8) != 0) begin
      fail($sformatf("model result out of range: %0d %0d %0d", disp, conf, seed));
    end
    unique case (out_kind)
      OutMaps: begin
        addr = longint'(desc.disp_base) + longint'(y) * longint'(desc.disp_stride) + longint'(2 * x);
        expect_byte(addr, 8'(disp));
        expect_byte(addr + 1, 8'(disp >> 8));
        addr = longint'(desc.conf_base) + longint'(y) * longint'(desc.conf_stride) + longint'(x);
        expect_byte(addr, 8'(conf));
      end
      OutRaw: begin
        row  = pad_row(longint'(2 * level_size(int'(desc.width), int'(desc.half_res))));
        addr = longint'(desc.scratch_base) + raw_disp_offset + longint'(y) * row + longint'(2 * x);
        expect_byte(addr, 8'(disp));
        expect_byte(addr + 1, 8'(disp >> 8));
        row  = pad_row(longint'(level_size(int'(desc.width), int'(desc.half_res))));
        addr = longint'(desc.scratch_base) + raw_conf_offset + longint'(y) * row + longint'(x);
        expect_byte(addr, 8'(conf));
      end
      OutSeed: begin
        row  = pad_row(longint'(level_size(int'(desc.width), level)));
        addr = longint'(desc.scratch_base) + seed_offset[level] + longint'(y) * row + longint'(x);
        expect_byte(addr, 8'(seed));
      end
      default: begin
      end
    endcase
  endfunction

  // Tiles of the level's grid, as the specification places them: tile i of
  // an axis starts at i * (Z - OV) and its core leaves OV/2 to each neighbour.
  // The tiles of one call are neighbours in a row, so their cores are apart.
  function automatic void span(int size, int tile_size, int index, output int start,
                               output int extent, output int core_start, output int core_end);
    int count;
    int half_overlap;
    count        = tile_count(size, tile_size, int'(desc.overlap));
    half_overlap = int'(desc.overlap) / 2;
    start        = index * (tile_size - int'(desc.overlap));
    extent       = (size - start < tile_size) ? size - start : tile_size;
    core_start   = start + ((index > 0) ? half_overlap : 0);
    core_end     = start + extent - 1 - ((index < count - 1) ? half_overlap : 0);
  endfunction

  // Span values are kept as plain integers, most of whose bits stay unread
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic add_tiles(input int level, input out_kind_e out_kind, input int count);
    int level_width;
    int level_height;
    int columns;
    int tile_row;
    int first;
    int y_start;
    int y_extent;
    int y_core_start;
    int y_core_end;
    level_width = level_size(int'(desc.width), level);
    level_height = level_size(int'(desc.height), level);
    columns = tile_count(level_width, int'(desc.tile_width[level]), int'(desc.overlap));
    tile_row =
        $urandom_range(0, tile_count(level_height, TileHeight[level], int'(desc.overlap)) - 1);
    first = $urandom_range(0, columns - 1);
    span(level_height, TileHeight[level], tile_row, y_start, y_extent, y_core_start, y_core_end);
    for (int index = first; index < first + count && index < columns; index++) begin
      tile_cmd_t cmd;
      int        x_start;
      int        x_extent;
      int        x_core_start;
      int        x_core_end;
      span(level_width, int'(desc.tile_width[level]), index, x_start, x_extent, x_core_start,
           x_core_end);
      cmd              = '0;
      cmd.level        = LevelWidth'(level);
      cmd.x0           = XWidth'(x_start);
      cmd.y0           = YWidth'(y_start);
      cmd.cols         = XWidth'(x_extent);
      cmd.rows         = (RowWidth + 1)'(y_extent);
      cmd.core_x0      = XWidth'(x_core_start);
      cmd.core_x1      = XWidth'(x_core_end);
      cmd.core_y0      = YWidth'(y_core_start);
      cmd.core_y1      = YWidth'(y_core_end);
      cmd.level_width  = XWidth'(level_width);
      cmd.level_height = YWidth'(level_height);
      cmd.tile_col     = XWidth'(index);
      cmd.tile_row     = YWidth'(tile_row);
      cmd.out_kind     = ($urandom_range(0, 7) == 0) ? OutNone : out_kind;
      job_tiles.push_back(cmd);
    end
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------
  // The testbench starts a zigzag with final nodes only against a credit, as
  // the store does, and counts the zigzags that had to wait for one
  int credits;
  int credit_waits;

  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && !tile.flush && beliefs.credit) begin
        credits++;
        if (credits > beliefs.Credits) fail($sformatf("%0d credits returned", credits));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Belief driver
  // ---------------------------------------------------------------------------
  // Sends the first-pass beliefs of every zigzag of the tile's sweep, and
  // records the expected bytes of its final core nodes
  task automatic sweep_tile(input int iterations, input int kind);
    int x_end;
    x_end = int'(current.x0) + int'(current.cols) - 1;
    for (int front = int'(current.x0) + 1; front - iterations <= x_end; front += 2) begin
      for (int level = 1; level <= iterations; level++) begin
        int         x_left;
        int         colour;
        int         values     [NumPe][ModelDisp];
        int         descending;
        node_info_t info;
        x_left = front - level;
        colour = (level - 1) % 2;
        if (x_left + 1 < int'(current.x0) || x_left > x_end) continue;

        info        = '0;
        info.level  = current.level;
        info.x_left = XWidth'(x_left);
        info.y0     = current.y0;
        for (int lane = 0; lane < NumPe; lane++) begin
          int x;
          int y;
          int centre;
          int spread;
          int lane_kind;
          y = int'(current.y0) + lane;
          x = (((x_left + y) & 1) == colour) ? x_left : x_left + 1;
          info.col_odd[lane] = (x != x_left);
          centre    = $urandom_range(0, int'(desc.disp_range) - 1);
          spread    = $urandom_range(0, 2000);
          lane_kind = (kind >= 0) ? kind : $urandom_range(0, 5);
          for (int d = 0; d < ModelDisp; d++) begin
            values[lane][d] = (d < int'(desc.disp_range)) ?
                pick_belief(lane_kind, d, int'(desc.disp_range), centre, spread) : 0;
          end
          if (level >= iterations - 1 && lane < int'(current.rows) && x >= int'(current.core_x0)
              && x <= int'(current.core_x1) && y >= int'(current.core_y0) && y <= int'(current.core_y1)
              && current.out_kind != OutNone) begin
            info.final_node[lane] = 1'b1;
            expect_node(current.out_kind, int'(current.level), x, y, values[lane]);
          end
        end

        if (info.final_node != '0) begin
          if (credits == 0) credit_waits++;
          while (credits == 0) @(negedge clk);
          credits--;
        end

        // One zigzag's first pass, then the rest of its period
        descending = $urandom_range(0, 1);
        for (int index = 0; index < int'(desc.disp_range); index++) begin
          logic [DispIdxWidth-1:0] d;
          d = DispIdxWidth'((descending != 0) ? int'(desc.disp_range) - 1 - index : index);
          beliefs.valid <= 1'b1;
          beliefs.first <= (index == 0);
          beliefs.last <= (index == int'(desc.disp_range) - 1);
          beliefs.descending <= descending[0];
          beliefs.d <= d;
          beliefs.info       <= (index == 0) ? info
                              : node_info_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
          for (int lane = 0; lane < NumPe; lane++) begin
            beliefs.belief[lane] <= MsgWidth'(values[lane][d]);
          end
          @(negedge clk);
        end
        beliefs.valid <= 1'b0;
        repeat (int'(desc.disp_range) + 4 + $urandom_range(0, zigzag_slack)) @(negedge clk);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tile completion and checks
  // ---------------------------------------------------------------------------
  // A tile is done once its every byte has its write response
  task automatic check_tile(input int index);
    int     missing;
    longint addresses[$];
    missing = 0;
    if (tile_bytes.exists(index)) addresses = tile_bytes[index];
    foreach (addresses[n]) begin
      longint addr;
      addr = addresses[n];
      if (!memory.exists(addr)) begin
        missing++;
        if (missing < 5) fail($sformatf("tile %0d done but byte at %h not written", index, addr));
      end else if (memory[addr] != expected[addr]) begin
        fail($sformatf(
             "byte at %h is %02h, expected %02h (out kind %0d)",
             addr,
             memory[addr],
             expected[addr],
             job_tiles[index].out_kind
             ));
      end
    end
    if (missing != 0) fail($sformatf("%0d bytes missing at tile done", missing));
  endtask

  // Every written byte belongs to a core node of the job
  task automatic check_job();
    foreach (memory[addr]) begin
      if (!expected.exists(addr)) fail($sformatf("byte at %h written outside the cores", addr));
    end
    nodes_checked += expected.size();
    expected.delete();
    memory.delete();
    tile_bytes.delete();
    job_tiles.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  // The tiles of a job are swept back to back, as an engine runs them, while
  // their commands wait in a queue of two and each tile is checked as it is
  // done. A job ends when its last tile is done.
  task automatic run_job(input int iterations, input int kind);
    int count;
    count = job_tiles.size();
    fork
      begin
        for (int index = 0; index < count; index++) begin
          tile.cmd_valid <= 1'b1;
          tile.cmd       <= job_tiles[index];
          @(posedge clk);
          while (!(tile.cmd_valid && tile.cmd_ready)) @(posedge clk);
          @(negedge clk);
          tile.cmd_valid <= 1'b0;
          while (sweep_index < index + 1 && index + 1 < count) @(negedge clk);
        end
      end
      begin
        for (int index = 0; index < count; index++) begin
          sweep_index = index;
          current     = job_tiles[index];
          sweep_tile(iterations, kind);
        end
        sweep_index = count;
      end
      begin
        for (int index = 0; index < count; index++) begin
          while (dones_seen == tiles_done) @(posedge clk);
          @(negedge clk);
          check_tile(index);
          tiles_done++;
        end
      end
    join
    check_job();
  endtask

  // One job of a few tiles at one level
  task automatic run_tiles(input int level, input out_kind_e out_kind, input int iterations,
                           input int kind, input int count);
    add_tiles(level, out_kind, count);
    run_job(iterations, kind);
  endtask

  // Last beat of a zigzag with final nodes, as the DUT samples it
  logic final_zigzag;
  logic final_last_beat;

  always @(posedge clk) begin
    if (beliefs.valid && beliefs.first) final_zigzag <= beliefs.info.final_node != '0;
  end

  assign final_last_beat = beliefs.valid && beliefs.last && final_zigzag;

  // A job stopped by a one-cycle reset in the cycle after the last beat of a
  // zigzag with final nodes. The reset must drop that zigzag and leave
  // selection idle, with no node written and no credit returned.
  int resets_done;

  task automatic reset_job();
    int writes_before;
    int count;
    int skip;
    add_tiles(0, OutMaps, 3);
    foreach (job_tiles[index]) job_tiles[index].out_kind = OutMaps;
    count = job_tiles.size();
    fork
      run_job(4, -1);
    join_none

    // Pulse after a few zigzags with final nodes, or once the sweep has ended
    skip = $urandom_range(0, 5);
    @(posedge clk);
    while (!(final_last_beat && skip == 0) && sweep_index < count) begin
      if (final_last_beat) skip--;
      @(posedge clk);
    end
    @(negedge clk);
    disable fork;
    rst_n = 1'b0;
    beliefs.valid  <= 1'b0;
    tile.cmd_valid <= 1'b0;
    requests.delete();
    beats_in.delete();
    completed.delete();
    completed_bytes.delete();
    collecting.delete();
    @(negedge clk);
    rst_n         = 1'b1;
    credits       = beliefs.Credits;
    writes_before = writes_requested;
    repeat (200) @(negedge clk);
    if (writes_requested != writes_before) fail("write requested after a reset");
    if (!tile.idle) fail("not idle after a reset");
    dones_seen = tiles_done;
    expected.delete();
    memory.delete();
    tile_bytes.delete();
    job_tiles.delete();
    resets_done++;
  endtask

  // A job stopped part way by a flush, which the write DMA also takes: its
  // queues are emptied and no response of the stopped job comes back
  task automatic flush_job();
    add_tiles(0, OutMaps, 3);
    fork
      run_job(4, -1);
    join_none
    repeat ($urandom_range(200, 6000)) @(negedge clk);
    disable fork;
    beliefs.valid  <= 1'b0;
    tile.cmd_valid <= 1'b0;
    tile.flush     <= 1'b1;
    @(negedge clk);
    while (!tile.idle) @(negedge clk);
    requests.delete();
    beats_in.delete();
    completed.delete();
    completed_bytes.delete();
    collecting.delete();
    tile.flush <= 1'b0;
    credits = beliefs.Credits;
    @(negedge clk);
    dones_seen = tiles_done;
    expected.delete();
    memory.delete();
    tile_bytes.delete();
    job_tiles.delete();
    flushes_done++;
  endtask

  initial begin
    errors         = 0;
    flushes_done   = 0;
    resets_done    = 0;
    credits        = beliefs.Credits;
    credit_waits   = 0;
    tiles_done     = 0;
    nodes_checked  = 0;
    sweep_index    = 0;
    rst_n          = 1'b0;
    tile.cmd_valid = 1'b0;
    tile.flush     = 1'b0;
    beliefs.valid  = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Final maps at every range, with the worst-case sweep of T = 4
    foreach (RangeList[index]) begin
      make_job(DispCntWidth'(RangeList[index]), 1'b0, AlgoBlock, LevelWidth'(1));
      run_tiles(0, OutMaps, 4, -1, 3);
    end

    // Raw maps at half resolution, seeds of coarse levels, tiles without output
    make_job(DispCntWidth'(32), 1'b1, AlgoHierarchical, LevelWidth'(3));
    run_tiles(1, OutRaw, 4, -1, 2);
    run_tiles(2, OutSeed, 4, -1, 2);
    run_tiles(3, OutSeed, 8, -1, 1);
    run_tiles(1, OutRaw, 4, -1, 4);
    make_job(DispCntWidth'(24), 1'b0, AlgoTile, LevelWidth'(1));
    run_tiles(0, OutRaw, 6, -1, 2);

    // Directed belief shapes
    for (int kind = 0; kind <= 5; kind++) begin
      make_job(DispCntWidth'($urandom_range(MinDisp, MaxDisp)), 1'b0, AlgoBlock, LevelWidth'(1));
      run_tiles(0, OutMaps, 4, kind, 1);
    end

    // Flushes in the middle of a job, each followed by a normal job
    for (int n = 0; n < 3; n++) begin
      make_job(DispCntWidth'($urandom_range(MinDisp, MaxDisp / 2)), 1'b0, AlgoBlock,
               LevelWidth'(1));
      flush_job();
      run_tiles(0, OutMaps, 4, -1, 2);
    end

    // Resets in the middle of a job, each followed by a normal job
    for (int n = 0; n < reset_pulses; n++) begin
      make_job(DispCntWidth'($urandom_range(MinDisp, MaxDisp / 2)), 1'b0, AlgoBlock,
               LevelWidth'(1));
      reset_job();
      run_tiles(0, OutMaps, 4, -1, 2);
    end

    // Random jobs and tiles
    for (int n = 0; n < tiles; n++) begin
      logic      half_res;
      algo_e     algorithm;
      int        levels;
      int        level;
      out_kind_e out_kind;
      half_res  = 1'($urandom_range(0, 1));
      algorithm = algo_e'($urandom_range(0, 2));
      levels    = (algorithm == AlgoHierarchical) ? $urandom_range(1, 4 - int'(half_res)) : 1;
      make_job(DispCntWidth'($urandom_range(MinDisp, MaxDisp / 2)), half_res, algorithm,
               LevelWidth'(levels));
      level = int'(half_res) + $urandom_range(0, levels - 1);
      if (level > int'(half_res)) begin
        out_kind = OutSeed;
      end else if (half_res) begin
        out_kind = OutRaw;
      end else begin
        out_kind = ($urandom_range(0, 1) == 1) ? OutRaw : OutMaps;
      end
      run_tiles(level, out_kind, 2 * $urandom_range(2, 4), -1, $urandom_range(1, 4));
    end

    repeat (50) @(negedge clk);
    if (!tile.idle) fail("not idle at the end");
    $display(
        "%0d tiles, %0d bytes checked, %0d writes, %0d flushes, %0d resets, %0d zigzags waited for a credit",
        tiles_done, nodes_checked, writes_answered, flushes_done, resets_done, credit_waits);
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

endmodule
