// =============================================================================
// dgv_tb_axi_mem.svh  Behavioural AXI4 memory with checks and error injection
// =============================================================================

class dgv_tb_axi_mem;
  localparam int LineBytes = BeatBytes;
  localparam longint PageBytes = 4096;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [2:0] SizeBeat = 3'd4;
  localparam logic [3:0] CacheValue = 4'b0011;

  // Kinds of region
  localparam int RegionWrite = 1;
  localparam int RegionRead = 2;
  localparam int RegionScratch = 4;

  typedef logic [AddrWidth-5:0] line_t;

  typedef struct packed {
    int     owner;
    int     kind;
    longint base;
    longint row_bytes;
    longint stride;
    longint rows;
  } region_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0]  id;
    logic [AddrWidth-1:0]   addr;
    logic [AxiLenWidth-1:0] len;
    logic [AxiLenWidth-1:0] beat;
    longint                 due;
    logic [1:0]             resp;
    logic [AxiLenWidth-1:0] error_beat;
  } read_burst_t;

  typedef struct packed {
    logic [AddrWidth-1:0]   addr;
    logic [AxiLenWidth-1:0] len;
    logic [AxiLenWidth:0]   beats;
    longint                 due;
    logic [1:0]             resp;
    logic                   responded;
  } write_burst_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    last;
  } write_beat_t;

  virtual dgv_tb_axi_if                    vif;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  int unsigned                             read_latency;
  int unsigned                             write_latency;
  int unsigned                             scratch_write_latency;
  int unsigned                             ready_percent;
  int unsigned                             write_ready_percent;
  int unsigned                             valid_percent;
  int unsigned                             scratch_hold_min;
  int unsigned                             scratch_hold_max;
  bit                                      interleave;
  bit                                      fixed_latency;
  bit                                      in_order;
  bit                                      hold_requests;
  bit                                      hold_reads;
  bit                                      hold_writes;
  bit                                      hold_write_responses;
  int unsigned                             responses_passing;

  // ---------------------------------------------------------------------------
  // Storage, regions and transactions
  // ---------------------------------------------------------------------------
  bit                   [AxiDataWidth-1:0] lines                   [line_t];
  bit                   [AxiStrbWidth-1:0] dut_written             [line_t];
  bit                   [AxiDataWidth-1:0] shadow                  [line_t];
  bit                   [AxiStrbWidth-1:0] shadow_valid            [line_t];
  int                                      writes_in_flight        [line_t];
  int                                      reads_in_flight         [line_t];
  region_t                                 regions                 [     $];
  read_burst_t                             reads                   [     $];
  write_burst_t                            writes                  [     $];
  write_beat_t                             beats_waiting           [     $];
  write_beat_t                             beats_paired            [     $];
  int                                      serving;
  longint                                  cycle;

  // ---------------------------------------------------------------------------
  // Error injection: by address window or by transaction count, once
  // ---------------------------------------------------------------------------
  bit                                      read_error_armed;
  longint                                  read_error_low;
  longint                                  read_error_high;
  int                                      read_error_count;
  logic                 [             1:0] read_error_resp;
  bit                                      write_error_armed;
  longint                                  write_error_low;
  longint                                  write_error_high;
  int                                      write_error_count;
  logic                 [             1:0] write_error_resp;
  int                                      read_errors_injected;
  int                                      read_errors_given;
  int                                      write_errors_injected;
  int unsigned                             write_responses;

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------
  int unsigned                             read_bursts;
  int unsigned                             write_bursts;
  int unsigned                             read_beats;
  int unsigned                             write_beats;
  int unsigned                             max_reads_outstanding;
  int unsigned                             write_valid_cycles;
  int unsigned                             responses_held;
  int unsigned                             stray_reads;
  int unsigned                             scratch_beats_checked;
  int unsigned                             unwritten_scratch_reads;
  int unsigned                             violations;

  // Bursts that touch a window set by a test
  longint                                  watch_low;
  longint                                  watch_high;
  int unsigned                             watch_reads;
  int unsigned                             watch_writes;

  function new(virtual dgv_tb_axi_if bus);
    vif = bus;
    if (!$value$plusargs("MEM_RD_LAT=%d", read_latency)) read_latency = 24;
    if (!$value$plusargs("MEM_WR_LAT=%d", write_latency)) write_latency = 12;
    // Responses of writes to the scratch area alone may be slower
    if (!$value$plusargs("MEM_SCRATCH_WR_LAT=%d", scratch_write_latency)) begin
      scratch_write_latency = write_latency;
    end
    if (!$value$plusargs("MEM_READY=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("MEM_WREADY=%d", write_ready_percent)) write_ready_percent = ready_percent;
    if (!$value$plusargs("MEM_VALID=%d", valid_percent)) valid_percent = 80;
    if (!$value$plusargs("MEM_INTERLEAVE=%d", interleave)) interleave = 0;
    if (!$value$plusargs("MEM_FIXED_LAT=%d", fixed_latency)) fixed_latency = 0;
    if (!$value$plusargs("MEM_IN_ORDER=%d", in_order)) in_order = 0;
    if (!$value$plusargs("MEM_HOLD_MIN=%d", scratch_hold_min)) scratch_hold_min = 0;
    if (!$value$plusargs("MEM_HOLD_MAX=%d", scratch_hold_max)) scratch_hold_max = 0;
    hold_requests         = 0;
    hold_reads            = 0;
    hold_writes           = 0;
    hold_write_responses  = 0;
    responses_passing     = 0;
    write_responses       = 0;
    watch_low             = 0;
    watch_high            = 0;
    watch_reads           = 0;
    watch_writes          = 0;
    serving               = -1;
    cycle                 = 0;
    violations            = 0;
    read_error_armed      = 0;
    write_error_armed     = 0;
    read_errors_injected  = 0;
    read_errors_given     = 0;
    write_errors_injected = 0;
    clear_statistics();
    vif.awready = 1'b0;
    vif.wready  = 1'b0;
    vif.arready = 1'b0;
    vif.bvalid  = 1'b0;
    vif.rvalid  = 1'b0;
    vif.bid     = '0;
    vif.bresp   = '0;
    vif.rid     = '0;
    vif.rdata   = '0;
    vif.rresp   = '0;
    vif.rlast   = 1'b0;
    $display(
        "memory: read latency %0d, write latency %0d, ready %0d %%, valid %0d %%, interleave %0d",
        read_latency, write_latency, ready_percent, valid_percent, interleave);
    report_write_settings();
  endfunction

  function void report_write_settings();
    $display("memory: AW and W ready %0d %%, scratch write responses held %0d to %0d cycles",
             write_ready_percent, scratch_hold_min, scratch_hold_max);
    $display("memory: scratch write latency %0d", scratch_write_latency);
  endfunction

  function void clear_statistics();
    read_bursts             = 0;
    write_bursts            = 0;
    read_beats              = 0;
    write_beats             = 0;
    max_reads_outstanding   = 0;
    write_valid_cycles      = 0;
    responses_held          = 0;
    stray_reads             = 0;
    scratch_beats_checked   = 0;
    unwritten_scratch_reads = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Contents
  // ---------------------------------------------------------------------------
  // Contents of a line never written
  function bit [AxiDataWidth-1:0] fill_line(input line_t line);
    bit [31:0] hash = 32'h9E37_79B9 * (line[31:0] ^ {4'h0, line[35:32], 24'h5A_C3E1});
    return {hash ^ 32'h0F0F_1234, hash * 3, ~hash, hash ^ 32'hA5A5_A5A5};
  endfunction

  function bit [AxiDataWidth-1:0] line_data(input line_t line);
    return lines.exists(line) ? lines[line] : fill_line(line);
  endfunction

  function void poke(input longint address, input byte unsigned value);
    line_t                    line = line_t'(address >> 4);
    int                       lane = int'(address & 15);
    bit    [AxiDataWidth-1:0] data = line_data(line);
    data[lane*8+:8] = value;
    lines[line] = data;
    if (dut_written.exists(line)) dut_written[line][lane] = 1'b0;
    if (shadow.exists(line)) begin
      shadow[line][lane*8+:8]  = value;
      shadow_valid[line][lane] = 1'b1;
    end
  endfunction

  function byte unsigned peek(input longint address);
    bit [AxiDataWidth-1:0] data = line_data(line_t'(address >> 4));
    return data[int'(address&15)*8+:8];
  endfunction

  function bit was_written(input longint address);
    line_t line = line_t'(address >> 4);
    return dut_written.exists(line) && dut_written[line][int'(address&15)];
  endfunction

  // ---------------------------------------------------------------------------
  // Regions: maps may be written, images read, scratch both
  // ---------------------------------------------------------------------------
  function void add_region(input int owner, input int kind, input longint base,
                           input longint row_bytes, input longint stride, input longint rows);
    region_t region;
    region.owner     = owner;
    region.kind      = kind;
    region.base      = base;
    region.row_bytes = row_bytes;
    region.stride    = stride;
    region.rows      = rows;
    if (row_bytes > 0 && rows > 0) regions.push_back(region);
  endfunction

  function void remove_regions(input int owner);
    for (int i = regions.size() - 1; i >= 0; i--) begin
      if (regions[i].owner == owner) regions.delete(i);
    end
  endfunction

  function int region_kinds(input longint address);
    int kinds = 0;
    foreach (regions[i]) begin
      longint offset = address - regions[i].base;
      if (offset >= 0 && offset / regions[i].stride < regions[i].rows
          && offset % regions[i].stride < regions[i].row_bytes) begin
        kinds |= regions[i].kind;
      end
    end
    return kinds;
  endfunction

  // ---------------------------------------------------------------------------
  // Boundary buffers left by a job, against the model's last run
  // ---------------------------------------------------------------------------
  // Returns the number of records that differ; prints the first few with their place in
  // the layout, the first differing value index and how many values of the record differ
  function int check_boundaries(input int job_id, input longint scratch_base,
                                input int max_print = 10);
    int records_checked = 0;
    int records_wrong = 0;
    for (int level = 0; level < NumLevels; level++) begin
      for (int parity = 0; parity < 2; parity++) begin
        for (int horizontal = 0; horizontal < 2; horizontal++) begin
          int region = dgv_dpi_boundary_region(level, parity, horizontal);
          int borders = dgv_dpi_boundary_shape(level, horizontal, 0);
          int tiles = dgv_dpi_boundary_shape(level, horizontal, 1);
          int length = dgv_dpi_boundary_shape(level, horizontal, 2);
          int record_bytes = dgv_dpi_boundary_shape(level, horizontal, 3);
          if (region < 0) continue;
          for (int border = 0; border < borders; border++) begin
            for (int tile = 0; tile < tiles; tile++) begin
              for (int direction = 0; direction < 2; direction++) begin
                for (int position = 0; position < length; position++) begin
                  longint index = ((longint'(border) * tiles + tile) * 2 + direction) * length
                                + position;
                  longint address = scratch_base + region + index * record_bytes;
                  int first_wrong = -1;
                  int values_wrong = 0;
                  int expect_first = 0;
                  int got_first = 0;
                  bit unwritten = 0;
                  if (dgv_dpi_boundary_value(
                          level, parity, horizontal, border, tile, direction, position, 0
                      ) < 0) begin
                    continue;
                  end
                  records_checked++;
                  for (int value = 0; value * 2 < record_bytes; value++) begin
                    int expected = dgv_dpi_boundary_value(
                        level, parity, horizontal, border, tile, direction, position, value
                    );
                    longint byte_address = address + 2 * value;
                    int got = int'(peek(byte_address)) | (int'(peek(byte_address + 1)) << 8);
                    if (expected < 0) break;
                    if (!was_written(byte_address) || !was_written(byte_address + 1)) unwritten = 1;
                    if (got != expected) begin
                      if (first_wrong < 0) begin
                        first_wrong  = value;
                        expect_first = expected;
                        got_first    = got;
                      end
                      values_wrong++;
                    end
                  end
                  if (first_wrong >= 0) begin
                    if (records_wrong < max_print) begin
                      string place = $sformatf(
                          "level %0d, parity %0d, %s border %0d, tile %0d, direction %0d",
                          level,
                          parity,
                          horizontal ? "horizontal" : "vertical",
                          border,
                          tile,
                          direction
                      );
                      string values = $sformatf(
                          "value %0d is %h, expected %h, %0d values differ",
                          first_wrong,
                          16'(got_first),
                          16'(expect_first),
                          values_wrong
                      );
                      $display("  job %0d boundary record at %h: %s, position %0d: %s%s", job_id,
                               address, place, position, values, unwritten ? " (not written)" : "");
                    end
                    records_wrong++;
                  end
                end
              end
            end
          end
        end
      end
    end
    if (records_checked > 0) begin
      $display("job %0d: %0d of %0d boundary records differ from the model", job_id, records_wrong,
               records_checked);
    end
    return records_wrong;
  endfunction

  // ---------------------------------------------------------------------------
  // Error injection
  // ---------------------------------------------------------------------------
  function void inject_read_error(input longint low, input longint high, input int count,
                                  input logic [1:0] resp);
    read_error_armed = 1;
    read_error_low   = low;
    read_error_high  = high;
    read_error_count = count;
    read_error_resp  = resp;
  endfunction

  function void inject_write_error(input longint low, input longint high, input int count,
                                   input logic [1:0] resp);
    write_error_armed = 1;
    write_error_low   = low;
    write_error_high  = high;
    write_error_count = count;
    write_error_resp  = resp;
  endfunction

  // A count selects the count-th burst from now, else the first burst in the window
  function bit error_hit(inout int count, input longint first, input longint last,
                         input longint low, input longint high);
    if (count > 0) begin
      count--;
      return count == 0;
    end
    return first < high && last >= low;
  endfunction

  // ---------------------------------------------------------------------------
  // State queries
  // ---------------------------------------------------------------------------
  function int unsigned reads_outstanding();
    return reads.size();
  endfunction

  function int unsigned writes_outstanding();
    return writes.size();
  endfunction

  // Response that the oldest write will get, once all its beats are in
  function logic [1:0] oldest_write_resp();
    return writes.size() > 0 ? writes[0].resp : RespOkay;
  endfunction

  function bit idle();
    return reads.size() == 0 && writes.size() == 0 && beats_waiting.size() == 0;
  endfunction

  function void violation(input string text);
    violations++;
    $error("memory: %s", text);
  endfunction

  function int unsigned draw_latency(input int unsigned mean);
    if (mean == 0 || fixed_latency) return mean;
    return mean / 2 + $urandom_range(mean);
  endfunction

  function bit chance(input int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // A write into a scratch region may have its response held for a drawn time
  function int unsigned response_latency(input logic [AddrWidth-1:0] addr);
    if (scratch_hold_max > 0 && (region_kinds(longint'(addr)) & RegionScratch) != 0) begin
      responses_held++;
      return $urandom_range(scratch_hold_max, scratch_hold_min);
    end
    if ((region_kinds(longint'(addr)) & RegionScratch) != 0) begin
      return draw_latency(scratch_write_latency);
    end
    return draw_latency(write_latency);
  endfunction

  // ---------------------------------------------------------------------------
  // Burst rules shared by both address channels
  // ---------------------------------------------------------------------------
  function void check_burst(input string channel, input logic [AddrWidth-1:0] addr,
                            input logic [AxiLenWidth-1:0] len, input logic [2:0] size,
                            input logic [1:0] burst, input logic lock, input logic [3:0] cache,
                            input logic [2:0] prot);
    longint first = longint'(addr);
    longint last = first + (longint'(len) + 1) * LineBytes - 1;
    if (size != SizeBeat) violation($sformatf("%s size %0d at %h", channel, size, addr));
    if (burst != BurstIncr) violation($sformatf("%s burst type %0d at %h", channel, burst, addr));
    if (int'(len) >= MaxBurstBeats) begin
      violation($sformatf("%s length %0d at %h", channel, int'(len) + 1, addr));
    end
    if (addr[3:0] != 0) violation($sformatf("%s address %h not 16-byte aligned", channel, addr));
    if (first / PageBytes != last / PageBytes) begin
      violation($sformatf("%s burst %h, %0d beats, crosses 4 KB", channel, addr, int'(len) + 1));
    end
    if (lock != 0 || cache != CacheValue || prot != 0) begin
      violation($sformatf("%s lock %0d cache %b prot %b at %h", channel, lock, cache, prot, addr));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Read address
  // ---------------------------------------------------------------------------
  function void accept_read();
    read_burst_t burst;
    longint      first = longint'(vif.araddr);
    longint      last = first + (longint'(vif.arlen) + 1) * LineBytes - 1;
    int          kinds = 0;

    check_burst("AR", vif.araddr, vif.arlen, vif.arsize, vif.arburst, vif.arlock, vif.arcache,
                vif.arprot);
    if (reads.size() >= MaxReadsInFlight) begin
      violation($sformatf("AR %h accepted with %0d reads outstanding", vif.araddr, reads.size()));
    end
    foreach (reads[i]) begin
      if (reads[i].id == vif.arid) begin
        violation($sformatf("AR ID %0d reused while in flight", vif.arid));
      end
    end

    for (longint address = first; address <= last; address += LineBytes) begin
      line_t line = line_t'(address >> 4);
      // Boundary hazard: the write's B response has not been sent yet
      if (writes_in_flight.exists(line)) begin
        violation($sformatf(
                  "AR %h reads %sline %h with a write in flight",
                  vif.araddr,
                  (region_kinds(
                      address
                  ) & RegionScratch) != 0 ? "scratch " : "",
                  address
                  ));
      end
      reads_in_flight[line] = reads_in_flight.exists(line) ? reads_in_flight[line] + 1 : 1;
      kinds |= region_kinds(address);
    end
    if ((kinds & (RegionRead | RegionScratch)) == 0) stray_reads++;
    if (first < watch_high && last >= watch_low) watch_reads++;

    burst.id         = vif.arid;
    burst.addr       = vif.araddr;
    burst.len        = vif.arlen;
    burst.beat       = 0;
    burst.due        = cycle + longint'(draw_latency(read_latency));
    burst.resp       = RespOkay;
    burst.error_beat = 0;
    if (read_error_armed && error_hit(
            read_error_count, first, last, read_error_low, read_error_high
        )) begin
      read_error_armed = 0;
      read_errors_injected++;
      burst.resp       = read_error_resp;
      burst.error_beat = AxiLenWidth'($urandom_range(int'(vif.arlen)));
      $display("memory: read error %0d injected on AR %h, ID %0d, beat %0d", read_error_resp,
               vif.araddr, vif.arid, burst.error_beat);
    end
    reads.push_back(burst);
    read_bursts++;
    if (reads.size() > max_reads_outstanding) max_reads_outstanding = reads.size();
  endfunction

  // ---------------------------------------------------------------------------
  // Read data: the oldest due burst of each ID, one drawn at random, or the
  // oldest burst of all when the reads return in order
  // ---------------------------------------------------------------------------
  function int pick_read();
    int candidates[$];
    if (!interleave && serving >= 0) return serving;
    if (in_order) return reads.size() > 0 && reads[0].due <= cycle ? 0 : -1;
    foreach (reads[i]) begin
      bit older_same_id = 0;
      for (int j = 0; j < i; j++) if (reads[j].id == reads[i].id) older_same_id = 1;
      if (!older_same_id && reads[i].due <= cycle) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  task present_read(input int index);
    read_burst_t burst = reads[index];
    longint address = longint'(burst.addr) + longint'(burst.beat) * LineBytes;
    line_t line = line_t'(address >> 4);
    bit [AxiDataWidth-1:0] data = line_data(line);
    bit error = burst.resp != RespOkay && burst.beat == burst.error_beat;

    // Boundary scoreboard: what is served must be what was last written
    if ((region_kinds(address) & RegionScratch) != 0 && !error) begin
      scratch_beats_checked++;
      for (int lane = 0; lane < LineBytes; lane++) begin
        if (shadow.exists(line) && shadow_valid[line][lane]) begin
          if (shadow[line][lane*8+:8] != data[lane*8+:8]) begin
            violation($sformatf(
                      "scratch byte %h served %h, last written %h",
                      address + longint'(lane),
                      data[lane*8+:8],
                      shadow[line][lane*8+:8]
                      ));
          end
        end else begin
          unwritten_scratch_reads++;
        end
      end
    end

    vif.rvalid <= 1'b1;
    vif.rid    <= burst.id;
    vif.rdata  <= error ? ~data : data;
    vif.rresp  <= error ? burst.resp : RespOkay;
    vif.rlast  <= burst.beat == burst.len;
    serving = index;
  endtask

  function void finish_read_beat();
    read_beats++;
    if (reads[serving].resp != RespOkay && reads[serving].beat == reads[serving].error_beat) begin
      read_errors_given++;
    end
    reads[serving].beat++;
    if (reads[serving].beat > reads[serving].len) begin
      longint first = longint'(reads[serving].addr);
      for (int beat = 0; beat <= int'(reads[serving].len); beat++) begin
        line_t line = line_t'((first + beat * LineBytes) >> 4);
        reads_in_flight[line] = reads_in_flight[line] - 1;
        if (reads_in_flight[line] == 0) reads_in_flight.delete(line);
      end
      reads.delete(serving);
      serving = -1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Write address and data
  // ---------------------------------------------------------------------------
  function void accept_write_address();
    write_burst_t burst;
    longint       first = longint'(vif.awaddr);
    longint       last = first + (longint'(vif.awlen) + 1) * LineBytes - 1;

    check_burst("AW", vif.awaddr, vif.awlen, vif.awsize, vif.awburst, vif.awlock, vif.awcache,
                vif.awprot);
    if (vif.awid != 0) violation($sformatf("AW ID %0d at %h", vif.awid, vif.awaddr));
    for (longint address = first; address <= last; address += LineBytes) begin
      line_t line = line_t'(address >> 4);
      if (reads_in_flight.exists(line) && (region_kinds(address) & RegionScratch) != 0) begin
        violation($sformatf(
                  "AW %h writes scratch line %h with a read in flight", vif.awaddr, address));
      end
      writes_in_flight[line] = writes_in_flight.exists(line) ? writes_in_flight[line] + 1 : 1;
    end
    if (first < watch_high && last >= watch_low) watch_writes++;

    burst.addr      = vif.awaddr;
    burst.len       = vif.awlen;
    burst.beats     = 0;
    burst.due       = 0;
    burst.resp      = RespOkay;
    burst.responded = 0;
    if (write_error_armed && error_hit(
            write_error_count, first, last, write_error_low, write_error_high
        )) begin
      write_error_armed = 0;
      write_errors_injected++;
      burst.resp = write_error_resp;
      $display("memory: write error %0d injected on AW %h", write_error_resp, vif.awaddr);
    end
    writes.push_back(burst);
    write_bursts++;
  endfunction

  // Data beats join the oldest address that still lacks data
  function void pair_write_beats();
    while (beats_waiting.size() > 0) begin
      int          index = -1;
      write_beat_t beat;
      longint      address;
      line_t       line;
      foreach (writes[i]) begin
        if (index < 0 && writes[i].beats <= {1'b0, writes[i].len}) index = i;
      end
      if (index < 0) break;
      beat = beats_waiting.pop_front();
      address = longint'(writes[index].addr) + longint'(writes[index].beats) * LineBytes;
      line = line_t'(address >> 4);
      if (beat.last != (writes[index].beats == {1'b0, writes[index].len})) begin
        violation($sformatf(
                  "WLAST %0d on beat %0d of AW %h, length %0d",
                  beat.last,
                  writes[index].beats,
                  writes[index].addr,
                  int'(writes[index].len) + 1
                  ));
      end
      for (int lane = 0; lane < LineBytes; lane++) begin
        if (beat.strb[lane]) begin
          int kinds = region_kinds(address + longint'(lane));
          if ((kinds & (RegionWrite | RegionScratch)) == 0) begin
            violation(
                $sformatf(
                "write of byte %h outside the maps and the scratch area", address + longint'(lane)
                ));
          end
          if ((kinds & RegionScratch) != 0) begin
            if (!shadow.exists(line)) begin
              shadow[line] = line_data(line);
              shadow_valid[line] = '0;
            end
            shadow[line][lane*8+:8]  = beat.data[lane*8+:8];
            shadow_valid[line][lane] = 1'b1;
          end
        end
      end
      beats_paired.push_back(beat);
      writes[index].beats++;
      write_beats++;
      if (writes[index].beats > {1'b0, writes[index].len}) begin
        writes[index].due = cycle + longint'(response_latency(writes[index].addr));
      end
    end
  endfunction

  // Data lands when the response is presented, so a read issued before it may see old data
  function void commit_write(input write_burst_t burst);
    for (int beat = 0; beat <= int'(burst.len); beat++) begin
      write_beat_t paired = beats_paired.pop_front();
      line_t line = line_t'((longint'(burst.addr) + beat * LineBytes) >> 4);
      bit [AxiDataWidth-1:0] data = line_data(line);
      for (int lane = 0; lane < LineBytes; lane++) begin
        if (paired.strb[lane]) data[lane*8+:8] = paired.data[lane*8+:8];
      end
      lines[line] = data;
      if (!dut_written.exists(line)) dut_written[line] = '0;
      dut_written[line] |= paired.strb;
    end
  endfunction

  function void finish_write(input write_burst_t burst);
    for (int beat = 0; beat <= int'(burst.len); beat++) begin
      line_t line = line_t'((longint'(burst.addr) + beat * LineBytes) >> 4);
      writes_in_flight[line] = writes_in_flight[line] - 1;
      if (writes_in_flight[line] == 0) writes_in_flight.delete(line);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reset drops every transaction; the contents stay
  // ---------------------------------------------------------------------------
  function void drop_all();
    reads.delete();
    writes.delete();
    beats_waiting.delete();
    beats_paired.delete();
    writes_in_flight.delete();
    reads_in_flight.delete();
    shadow.delete();
    shadow_valid.delete();
    serving = -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------
  task run();
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask

  task step();
    cycle++;
    if (!vif.rst_n) begin
      drop_all();
      vif.awready <= 1'b0;
      vif.wready  <= 1'b0;
      vif.arready <= 1'b0;
      vif.bvalid  <= 1'b0;
      vif.rvalid  <= 1'b0;
      return;
    end

    // Address and data handshakes
    if (vif.arvalid && vif.arready) accept_read();
    if (vif.awvalid && vif.awready) accept_write_address();
    if (vif.wvalid) write_valid_cycles++;
    if (vif.wvalid && vif.wready) begin
      write_beat_t beat;
      beat.data = vif.wdata;
      beat.strb = vif.wstrb;
      beat.last = vif.wlast;
      beats_waiting.push_back(beat);
    end
    pair_write_beats();

    // Read data
    if (vif.rvalid && vif.rready) finish_read_beat();
    if (!vif.rvalid || vif.rready) begin
      int index = chance(valid_percent) ? pick_read() : -1;
      if (index >= 0 && reads[index].due <= cycle) begin
        present_read(index);
      end else begin
        vif.rvalid <= 1'b0;
        vif.rid    <= AxiIdWidth'($urandom);
        vif.rdata  <= {$urandom, $urandom, $urandom, $urandom};
        vif.rresp  <= 2'($urandom);
        vif.rlast  <= 1'($urandom);
      end
    end

    // Write responses, in order
    if (vif.bvalid && vif.bready) begin
      write_responses++;
      finish_write(writes[0]);
      void'(writes.pop_front());
    end
    if (!vif.bvalid || vif.bready) begin
      if (writes.size() > 0 && writes[0].beats > {1'b0, writes[0].len} && writes[0].due <= cycle
          && !writes[0].responded && (!hold_write_responses || responses_passing > 0) && chance(
              valid_percent
          )) begin
        if (hold_write_responses) responses_passing--;
        commit_write(writes[0]);
        writes[0].responded = 1;
        vif.bvalid <= 1'b1;
        vif.bid    <= '0;
        vif.bresp  <= writes[0].resp;
      end else begin
        vif.bvalid <= 1'b0;
        vif.bid    <= AxiIdWidth'($urandom);
        vif.bresp  <= 2'($urandom);
      end
    end

    vif.awready <= !hold_requests && !hold_writes && chance(write_ready_percent);
    vif.wready  <= !hold_requests && !hold_writes && chance(write_ready_percent);
    vif.arready <= !hold_requests && !hold_reads && chance(ready_percent);
  endtask
endclass
