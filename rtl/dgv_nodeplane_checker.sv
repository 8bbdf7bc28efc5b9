// =============================================================================
// dgv_nodeplane_checker.sv
// Slot liveness, cost ring and handshake checks of the store
// =============================================================================

// The checker learns the logical content of every physical word from the PE
// interface: each bank write in an out-beat cycle belongs to the position that
// the zigzag's lanes touch in that bank, at out_d. A slot has a pending reader
// until the colour-1 end has written its final value of iteration T, so a write
// that gives a word to another position while one of its slots is pending is a
// lost message. Bank reads are checked two cycles later, at the beat they feed,
// against the position that beat needs. Cost RAM words are tracked the same way
// against the first passes still to read each column pair.
module dgv_nodeplane_checker
  import dgv_pkg::*;
  import dgv_np_pkg::*;
#(
    parameter int Rows = NumPe
) (
    input logic clk,
    input logic rst_n,
    input logic core_rst_n,

    // Tile port
    input logic      cmd_valid,
    input logic      cmd_ready,
    input tile_cmd_t cmd,
    input job_desc_t desc,
    input logic      done,
    input logic      flush,
    input logic      idle,

    // Cost port
    input logic                                                  cost_valid,
    input logic                                                  cost_ready,
    input logic [      RowWidth:0]                               cost_row,
    input logic [      XWidth-1:0]                               cost_col,
    input logic [DispIdxWidth-1:0]                               cost_d_base,
    input logic [             1:0][CostLanes-1:0][CostWidth-1:0] cost_data,

    // PE port
    input logic                          valid,
    input logic                          first,
    input logic                          last,
    input logic                          second,
    input logic       [DispIdxWidth-1:0] d,
    input logic       [       NumPe-1:0] lane_valid,
    input node_info_t                    info,
    input logic                          out_valid,
    input logic                          out_second,
    input logic       [DispIdxWidth-1:0] out_d,
    input logic       [       NumPe-1:0] out_lane_valid,
    input logic                          norm_valid,

    // Banks
    input logic [2*Rows-1:0]                           bank_write_en,
    input logic [2*Rows-1:0][        MsgAddrWidth-1:0] bank_write_addr,
    input logic [2*Rows-1:0][            NumEdges-1:0] bank_write_mask,
    input logic [2*Rows-1:0]                           bank_read_en,
    input logic [2*Rows-1:0][        MsgAddrWidth-1:0] bank_read_addr,
    input logic [Rows/2-1:0]                           cost_write_en,
    input logic [Rows/2-1:0][$clog2(CostRamDepth)-1:0] cost_write_addr,

    // Boundary streams
    input logic                     vert_valid,
    input logic                     vert_ready,
    input logic                     vert_side,
    input logic  [    RowWidth-1:0] vert_pos,
    input logic  [BndBeatWidth-1:0] vert_beat,
    input logic                     horiz_valid,
    input logic                     horiz_ready,
    input logic                     horiz_side,
    input logic  [      XWidth-1:0] horiz_pos,
    input logic  [BndBeatWidth-1:0] horiz_beat,
    input logic                     exp_valid,
    input logic                     exp_ready,
    input edge_e                    exp_side,
    input logic  [      XWidth-1:0] exp_pos,
    input logic  [BndBeatWidth-1:0] exp_beat,
    input logic  [AxiDataWidth-1:0] exp_data,
    input logic                     exp_last,

    // Boundary buffers
    input logic       vert_take_next,
    input logic       west_dead,
    input logic [1:0] vert_loaded,
    input logic [1:0] vert_capture_full,
    input logic [1:0] vert_capture_write,
    input logic [1:0] horiz_capture_write,
    input logic [1:0] horiz_capture_busy
);

  // Bank reads lead the beat they feed by this many cycles, the last cost read
  // of a beat leads it by CostReadLead, and a cost beat is written the cycle
  // after it is taken
  localparam int ReadLead = 2;
  localparam int CostReadLead = 4;
  localparam int Banks = 2 * Rows;
  localparam int NoOwner = -1000000;

  // The slot model below is testbench-style code: blocking updates of arrays
  // inside one clocked process
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */

  logic unused_ports;

  assign unused_ports = ^{desc, info};

  default clocking @(posedge clk);
  endclocking

  // The tile, cost and boundary signals can reach the checker later than the
  // PE port and banks, so they enter reset in another cycle. Rules on those
  // signals alone use core_rst_n, their own reset, and every rule that reads
  // the PE port or banks uses rst_n.
  logic settled;
  logic core_settled;
  logic core_checks_off;

  always_ff @(posedge clk) begin
    settled      <= rst_n;
    core_settled <= core_rst_n;
  end

  assign core_checks_off = !core_rst_n || !core_settled;

  default disable iff (!rst_n || !settled);

  // ---------------------------------------------------------------------------
  // PE timing the store relies on
  // ---------------------------------------------------------------------------
  initial begin
    assert (2 * PeBypassBeats > PeMsgLatency + ReadLead - 1)
    else $error("second-pass reads after PeBypassBeats would miss first-pass writes");
    assert (PeNormLatency >= PeMsgLatency)
    else $error("norms before the last message write-back");
    assert (MinDisp + PeNormLatency - PeNormSkew > PeMsgLatency + ReadLead)
    else $error("next zigzag reads a disparity before its write-back");
    assert (PeNormSkew < 2 * MinDisp)
    else $error("norm sample point beyond the zigzag");
  end

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_cmd_hold :
  assert property (disable iff (core_checks_off)
                   cmd_valid && !cmd_ready && !flush |=> flush || (cmd_valid && $stable(
      cmd
  )))
  else $error("tile command changed while waiting");

  a_cost_hold :
  assert property (disable iff (core_checks_off)
                   cost_valid && !cost_ready && !flush |=> flush || (cost_valid && $stable(
      cost_row
  ) && $stable(
      cost_col
  ) && $stable(
      cost_d_base
  ) && $stable(
      cost_data
  )))
  else $error("cost beat changed while waiting");

  a_done_pulse :
  assert property (disable iff (core_checks_off) done |=> !done)
  else $error("done longer than one cycle");

  a_idle_quiet :
  assert property (idle |-> !valid)
  else $error("beats while idle");

  a_idle_ready :
  assert property (disable iff (core_checks_off) idle && !flush && !$past(flush) |-> cmd_ready)
  else $error("command port closed while idle");

  a_flush_closed :
  assert property (disable iff (core_checks_off) flush && $past(flush) |-> !cmd_ready)
  else $error("command port open during a flush");

  a_flush_no_done :
  assert property (disable iff (core_checks_off) flush |-> !done)
  else $error("tile done during a flush");

  a_beats_whole :
  assert property (valid && !last |=> valid)
  else $error("zigzag beats not contiguous");

  a_first_after_last :
  assert property (valid && last |=> !valid || first)
  else $error("beat after the last one of a zigzag without first");

  a_second_pass :
  assert property (valid && second && !last |=> valid && second)
  else $error("second pass interrupted");

  a_out_latency :
  assert property (valid |-> ##PeMsgLatency out_valid && out_d == $past(
      d, PeMsgLatency
  ) && out_second == $past(
      second, PeMsgLatency
  ))
  else $error("out beat not PeMsgLatency after its beat");

  a_norm_latency :
  assert property (valid && last |-> ##PeNormLatency norm_valid)
  else $error("norm_valid not PeNormLatency after the last beat");

  a_norm_only :
  assert property (norm_valid |-> $past(valid && last, PeNormLatency))
  else $error("norm_valid without a last beat");

  a_out_lanes :
  assert property (valid && first |-> ##PeMsgLatency out_lane_valid == $past(
      lane_valid, PeMsgLatency
  ))
  else $error("out_lane_valid differs from lane_valid");

  // ---------------------------------------------------------------------------
  // Boundary buffers
  // ---------------------------------------------------------------------------
  a_import_before_reads :
  assert property (disable iff (core_checks_off)
                   vert_valid && vert_ready && !vert_take_next |-> !vert_loaded[vert_side])
  else $error("import record written after the sweep began to read its side");

  a_import_next_west :
  assert property (disable iff (core_checks_off)
                   vert_take_next |-> west_dead && (vert_side == 1'b0))
  else $error("next tile's import written while the sweep still reads it");

  a_capture_room :
  assert property (disable iff (core_checks_off)
                   (vert_capture_write[0] |-> !vert_capture_full[0])
                   and (vert_capture_write[1] |-> !vert_capture_full[1]))
  else $error("west or east export captured into a full buffer");

  a_capture_slot :
  assert property (disable iff (core_checks_off)
                   (horiz_capture_write[0] |-> !horiz_capture_busy[0])
                   and (horiz_capture_write[1] |-> !horiz_capture_busy[1]))
  else $error("north or south export captured into a slot still to be sent");

  a_vert_hold :
  assert property (disable iff (core_checks_off)
                   vert_valid && !vert_ready && !flush |=> flush || vert_valid)
  else $error("import beat withdrawn");

  // A flush withdraws every export beat not yet taken, and so does reset
  a_export_hold :
  assert property (disable iff (core_checks_off)
                   exp_valid && !exp_ready && !flush |=> exp_valid && $stable(
      exp_side
  ) && $stable(
      exp_pos
  ) && $stable(
      exp_beat
  ) && $stable(
      exp_data
  ) && $stable(
      exp_last
  ))
  else $error("export beat withdrawn or changed while waiting");

  a_export_flush :
  assert property (disable iff (core_checks_off) flush |=> !exp_valid)
  else $error("export beat offered after a flush");

  a_export_reset :
  assert property (disable iff (1'b0) !core_rst_n |=> !exp_valid)
  else $error("export beat offered after reset");

  // Beat counts and order of every stream, against the tile commands
  typedef struct {
    int serial;
    int rows;
    int cols;
    int beats;
    bit import_side[NumEdges];
    bit export_side[NumEdges];
  } stream_tile_t;

  stream_tile_t vert_queue       [       $];
  stream_tile_t horiz_queue      [       $];
  int           export_queue     [NumEdges] [$];
  int           vert_count;
  int           horiz_count;
  int           export_count     [NumEdges];
  int           stream_serial;
  int           west_full_serial;

  function automatic void drop_empty();
    while (vert_queue.size() != 0 && !vert_queue[0].import_side[EdgeWest]
           && !vert_queue[0].import_side[EdgeEast]) begin
      void'(vert_queue.pop_front());
    end
    while (horiz_queue.size() != 0 && !horiz_queue[0].import_side[EdgeNorth]
           && !horiz_queue[0].import_side[EdgeSouth]) begin
      void'(horiz_queue.pop_front());
    end
  endfunction

  always @(posedge clk) begin
    if (!core_rst_n || flush) begin
      vert_queue.delete();
      horiz_queue.delete();
      for (int j = 0; j < NumEdges; j++) begin
        export_queue[j].delete();
        export_count[j] = 0;
      end
      vert_count       = 0;
      horiz_count      = 0;
      west_full_serial = -1;
      if (!core_rst_n) begin
        stream_serial = 0;
      end
    end else begin
      if (vert_valid && vert_ready) begin
        drop_empty();
        assert (vert_queue.size() != 0)
        else $error("import beat of no tile");
        if (vert_queue.size() != 0) begin
          stream_tile_t t;
          int           per_side;
          int           side;
          t        = vert_queue[0];
          per_side = t.rows * t.beats;
          side     = (t.import_side[EdgeWest] && vert_count < per_side) ? 0 : 1;
          assert (int'(vert_side) == side && int'(vert_pos) == (vert_count % per_side) / t.beats
                  && int'(vert_beat) == vert_count % t.beats)
          else
            $error(
                "import beat side %0d row %0d beat %0d out of order", vert_side, vert_pos, vert_beat
            );
          vert_count++;
          if (t.import_side[EdgeWest] && vert_count == per_side) begin
            west_full_serial = t.serial;
          end
          if (vert_count == per_side * (int'(t.import_side[EdgeWest]) + int'(t.import_side[EdgeEast]))) begin
            void'(vert_queue.pop_front());
            vert_count = 0;
          end
        end
      end

      if (horiz_valid && horiz_ready) begin
        drop_empty();
        assert (horiz_queue.size() != 0)
        else $error("import beat of no tile");
        if (horiz_queue.size() != 0) begin
          stream_tile_t t;
          int           sides;
          int           index;
          int           side;
          t     = horiz_queue[0];
          sides = int'(t.import_side[EdgeNorth]) + int'(t.import_side[EdgeSouth]);
          index = (horiz_count % (sides * t.beats)) / t.beats;
          side  = (t.import_side[EdgeNorth] && index == 0) ? 0 : 1;
          assert (int'(horiz_side) == side && int'(horiz_pos) == horiz_count / (sides * t.beats)
                  && int'(horiz_beat) == horiz_count % t.beats)
          else
            $error(
                "import beat side %0d column %0d beat %0d out of order",
                horiz_side,
                horiz_pos,
                horiz_beat
            );
          horiz_count++;
          if (horiz_count == t.cols * sides * t.beats) begin
            void'(horiz_queue.pop_front());
            horiz_count = 0;
          end
        end
      end

      if (exp_valid && exp_ready) begin
        int j;
        j = int'(exp_side);
        assert (export_queue[j].size() != 0)
        else $error("export beat on side %0d of no tile", j);
        if (export_queue[j].size() != 0) begin
          int beats;
          int along;
          beats = export_queue[j][0] % 256;
          along = export_queue[j][0] / 256;
          assert (int'(exp_pos) == export_count[j] / beats
                  && int'(exp_beat) == export_count[j] % beats
                  && exp_last == (export_count[j] == along * beats - 1))
          else
            $error("export beat side %0d position %0d beat %0d out of order", j, exp_pos, exp_beat);
          export_count[j]++;
          if (export_count[j] == along * beats) begin
            void'(export_queue[j].pop_front());
            export_count[j] = 0;
          end
        end
      end

      if (cmd_valid && cmd_ready) begin
        stream_tile_t t;
        t.serial = stream_serial++;
        t.rows   = int'(cmd.rows);
        t.cols   = int'(cmd.cols);
        t.beats  = (int'(desc.disp_range) + 8) / 8;
        for (int side = 0; side < NumEdges; side++) begin
          t.import_side[side] = (cmd.side[side] == SideImport);
          t.export_side[side] = side_exports(cmd.out_kind, cmd.side[side]);
          if (t.export_side[side]) begin
            export_queue[side].push_back(
                256 * ((side == int'(EdgeNorth) || side == int'(EdgeSouth)) ? t.cols : t.rows)
                + t.beats);
          end
        end
        vert_queue.push_back(t);
        horiz_queue.push_back(t);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tiles and zigzags, from the ports
  // ---------------------------------------------------------------------------
  // Cost beats belong to the oldest tile whose costs are still arriving, and
  // beats to the oldest tile not yet done; the two differ while the cost
  // channel runs ahead into the next tile.
  typedef struct {
    int serial;
    int x0;
    int y0;
    int cols;
    int rows;
    int iterations;
    int range;
    int pairs;
    bit keep_west;
    bit keep_east;
    bit import_west;
  } tile_t;

  typedef struct {
    int col[Rows];
    int iter[Rows];
    bit on[Rows];
    int colour;
  } zig_t;

  tile_t sweep_queue      [$];
  tile_t cost_queue       [$];
  tile_t sweep;
  int    serial;
  int    updates          [int];
  zig_t  in_zig;
  zig_t  out_queue        [$];
  zig_t  out_zig;
  int    in_index;
  int    next_serial;
  bit    next_import_west;
  int    out_index;

  function automatic bit in_tile(int c, int r);
    return (c >= 0) && (c < sweep.cols) && (r >= 0) && (r < sweep.rows);
  endfunction

  // A west or east side that does not carry zero keeps its border slots in the
  // banks, one column outside the tile
  function automatic bit border_slot(int c, int r);
    return (r >= 0) && (r < sweep.rows)
        && ((c == -1 && sweep.keep_west) || (c == sweep.cols && sweep.keep_east));
  endfunction

  function automatic int step_x(int j);
    return (j == int'(EdgeEast)) ? 1 : (j == int'(EdgeWest)) ? -1 : 0;
  endfunction

  function automatic int step_y(int j);
    return (j == int'(EdgeSouth)) ? 1 : (j == int'(EdgeNorth)) ? -1 : 0;
  endfunction

  // Position a zigzag touches in bank (r, p), or NoOwner
  function automatic int bank_position(zig_t z, int r, int p);
    int c;
    c = z.col[r];
    if (z.colour == 0) begin
      return (((c >>> 1) & 1) == p) ? c : NoOwner;
    end
    return ((((c - 1) >>> 1) & 1) == p) ? c - 1 : c + 1;
  endfunction

  // Slots of position (c, r) that the zigzag's lanes write
  function automatic logic [NumEdges-1:0] touched(zig_t z, int c, int r);
    logic [NumEdges-1:0] slots;
    slots = '0;
    for (int j = 0; j < NumEdges; j++) begin
      int nc;
      int nr;
      nc = c + step_x(j);
      nr = r + step_y(j);
      if (!(in_tile(
              c, r
          ) && (in_tile(
              nc, nr
          ) || border_slot(
              nc, nr
          ))) && !(border_slot(
              c, r
          ) && in_tile(
              nc, nr
          ))) begin
        continue;
      end
      if (z.colour == 0) begin
        slots[j] = z.on[r] && (z.col[r] == c);
      end else begin
        slots[j] = (nr >= 0) && (nr < Rows) && z.on[nr] && (z.col[nr] == nc);
      end
    end
    return slots;
  endfunction

  // ---------------------------------------------------------------------------
  // Physical words
  // ---------------------------------------------------------------------------
  int                    owner_tile [     Banks] [ MsgBankDepth];
  int                    owner_col  [     Banks] [ MsgBankDepth];
  int                    owner_d    [     Banks] [ MsgBankDepth];
  logic   [NumEdges-1:0] pending    [     Banks] [ MsgBankDepth];
  int                    live_words [     Banks];
  int                    peak_live;
  int                    read_tile  [ReadLead+1] [        Banks];
  int                    read_owner [ReadLead+1] [        Banks];
  int                    read_d     [ReadLead+1] [        Banks];
  bit                    read_seen  [ReadLead+1] [        Banks];
  longint                cost_owner [      Rows] [CostRingDepth];
  int                    cost_left  [longint];
  int                    cost_pairs;
  bit                    cost_taken;
  longint                cost_pair;
  int                    cost_row_q;
  int                    cost_reads;

  function automatic void clear_all();
    for (int b = 0; b < Banks; b++) begin
      live_words[b] = 0;
      for (int a = 0; a < MsgBankDepth; a++) begin
        owner_tile[b][a] = NoOwner;
        pending[b][a]    = '0;
      end
    end
    for (int s = 0; s < Rows; s++) begin
      for (int a = 0; a < CostRingDepth; a++) begin
        cost_owner[s][a] = -1;
      end
    end
    cost_left.delete();
    updates.delete();
    sweep_queue.delete();
    cost_queue.delete();
    out_queue.delete();
    cost_pairs = 0;
    in_index   = 0;
    out_index  = 0;
    cost_taken = 0;
  endfunction

  function automatic longint pair_key(int tile_serial, int pair);
    return longint'(tile_serial) * 65536 + longint'(pair);
  endfunction

  function automatic longint cost_key(int s, longint pair);
    return longint'(s) * 64'h1_0000_0000 + pair;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      clear_all();
      if (!rst_n) begin
        peak_live = 0;
        serial    = 0;
      end
    end else begin

      // Bank reads of this cycle, before this cycle's writes land
      for (int k = ReadLead; k > 0; k--) begin
        read_tile[k]  = read_tile[k-1];
        read_owner[k] = read_owner[k-1];
        read_d[k]     = read_d[k-1];
        read_seen[k]  = read_seen[k-1];
      end
      for (int b = 0; b < Banks; b++) begin
        read_seen[0][b]  = bank_read_en[b];
        read_tile[0][b]  = owner_tile[b][bank_read_addr[b]];
        read_owner[0][b] = owner_col[b][bank_read_addr[b]];
        read_d[0][b]     = owner_d[b][bank_read_addr[b]];
      end

      // Completion: every slot of the sweep has had its last reader
      if (done) begin
        int live;
        live = 0;
        foreach (live_words[b]) begin
          live += live_words[b];
        end
        assert (sweep_queue.size() != 0)
        else $error("done without a tile");
        assert (live == 0 && out_queue.size() == 0)
        else $error("tile done with %0d message words still to be read", live);
        if (sweep_queue.size() != 0) begin
          void'(sweep_queue.pop_front());
        end
        updates.delete();
        if (sweep_queue.size() != 0) begin
          sweep = sweep_queue[0];
        end
      end

      // New tile
      if (cmd_valid && cmd_ready) begin
        tile_t t;
        t.serial      = serial++;
        t.x0          = int'(cmd.x0);
        t.y0          = int'(cmd.y0);
        t.cols        = int'(cmd.cols);
        t.rows        = int'(cmd.rows);
        t.iterations  = int'(desc.iterations);
        t.range       = int'(desc.disp_range);
        t.pairs       = (t.cols + 1) / 2;
        t.keep_west   = (cmd.side[EdgeWest] != SideZero);
        t.keep_east   = (cmd.side[EdgeEast] != SideZero);
        t.import_west = (cmd.side[EdgeWest] == SideImport);
        if (sweep_queue.size() == 0) begin
          sweep = t;
        end
        sweep_queue.push_back(t);
        cost_queue.push_back(t);
        assert (t.rows <= Rows)
        else $error("tile of %0d rows on a store of %0d", t.rows, Rows);
      end

      // Beats presented: a new zigzag, and the reads that fed this beat
      if (valid) begin
        if (first) begin
          int x_left;
          x_left = int'($signed({1'b0, info.x_left}));
          if (info.x_left == '1) begin
            x_left = -1;
          end
          in_zig.colour = -1;
          for (int r = 0; r < Rows; r++) begin
            int key;
            in_zig.col[r]  = x_left + int'(info.col_odd[r]) - sweep.x0;
            in_zig.on[r]   = lane_valid[r];
            in_zig.iter[r] = 0;
            if (lane_valid[r]) begin
              key = (in_zig.col[r] + sweep.x0) * 4096 + sweep.y0 + r;
              in_zig.colour = (in_zig.col[r] + sweep.x0 + sweep.y0 + r) % 2;
              if (!updates.exists(key)) begin
                updates[key] = 0;
              end
              in_zig.iter[r] = 2 * updates[key] + in_zig.colour + 1;
              updates[key]++;
            end
          end
          out_queue.push_back(in_zig);
          in_index = 0;
        end
        check_reads();
        if (!second && in_index == sweep.range - 1 - CostReadLead) begin
          release_costs();
        end
        in_index++;
      end

      // Out beats and the bank writes of the same cycle
      if (out_valid) begin
        if (out_index == 0) begin
          assert (out_queue.size() != 0)
          else $fatal(1, "out beat without a zigzag");
          out_zig = out_queue.pop_front();
        end
        check_writes();
        out_index = (out_index == 2 * sweep.range - 1) ? 0 : out_index + 1;
      end else begin
        for (int b = 0; b < Banks; b++) begin
          assert (!bank_write_en[b])
          else $error("bank %0d written outside an out beat", b);
        end
      end

      // Cost ring: a beat is written the cycle after it is taken
      check_cost_writes();
      cost_taken = cost_valid && cost_ready;
      if (cost_taken) begin
        tile_t t;
        assert (cost_queue.size() != 0)
        else $fatal(1, "cost beat without a tile");
        t          = cost_queue[0];
        cost_pair  = pair_key(t.serial, (int'(cost_col) - t.x0) / 2);
        cost_row_q = int'(cost_row);
        cost_reads = ((int'(cost_col) - t.x0 + 1 < t.cols) ? 2 : 1) * t.iterations / 2;
        assert ((int'(cost_col) - t.x0) / 2 == cost_pairs)
        else $error("cost beat of column %0d out of pair order", cost_col);
        if (int'(cost_row) == t.rows - 1 && int'(cost_d_base) + CostLanes >= t.range) begin
          cost_pairs++;
          if (cost_pairs == t.pairs) begin
            void'(cost_queue.pop_front());
            cost_pairs = 0;
          end
        end
      end
    end

    next_serial      = (sweep_queue.size() > 1) ? sweep_queue[1].serial : -1;
    next_import_west = (sweep_queue.size() > 1) && sweep_queue[1].import_west;
  end

  // ---------------------------------------------------------------------------
  // Next tile's west records
  // ---------------------------------------------------------------------------
  // A done with a tile behind it is the cycle after that tile's promotion, and
  // the side state is loaded in the cycle after that. The count of west beats
  // is sampled here, so it includes a beat taken in the promotion cycle.
  a_next_west_loaded :
  assert property (done && next_import_west && (west_full_serial == next_serial)
                   |=> vert_loaded[SideWest])
  else $error("next tile started with all its west records taken but its west side not loaded");

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------
  task automatic check_writes();
    for (int b = 0; b < Banks; b++) begin
      int r;
      int p;
      int c;
      int a;
      bit was_live;
      logic [NumEdges-1:0] slots;
      if (!bank_write_en[b]) begin
        continue;
      end
      r = b / 2;
      p = b % 2;
      a = int'(bank_write_addr[b]);
      c = (out_zig.on[r] || out_zig.colour == 1) ? bank_position(out_zig, r, p) : NoOwner;
      slots = (c == NoOwner) ? '0 : touched(out_zig, c, r);
      assert (slots != '0)
      else $error("bank %0d written at %0d with no slot of the zigzag", b, a);
      if (slots == '0) begin
        continue;
      end

      // Slots outside the mask keep their content, so the mask must be exactly
      // the slots that the zigzag writes
      assert (bank_write_mask[b] == slots)
      else
        $error(
            "bank %0d word %0d written with mask %b, position %0d writes slots %b",
            b,
            a,
            bank_write_mask[b],
            c,
            slots
        );

      was_live = (pending[b][a] != '0);
      if (owner_tile[b][a] != sweep.serial || owner_col[b][a] != c
          || owner_d[b][a] != int'(out_d)) begin
        assert (!was_live)
        else
          $error(
              "bank %0d word %0d: position %0d d %0d overwritten by position %0d d %0d while slots %b still have readers",
              b,
              a,
              owner_col[b][a],
              owner_d[b][a],
              c,
              out_d,
              pending[b][a]
          );
        owner_tile[b][a] = sweep.serial;
        owner_col[b][a]  = c;
        owner_d[b][a]    = int'(out_d);
        pending[b][a]    = '0;
      end

      // The final value of iteration T from the colour-1 end has no reader left
      for (int j = 0; j < NumEdges; j++) begin
        if (slots[j]) begin
          int writer;
          writer = (out_zig.colour == 0) ? r : r + step_y(j);
          if (border_slot(c, r) || border_slot(c + step_x(j), r)) begin
            pending[b][a][j] = !out_second;
          end else begin
            pending[b][a][j] = !(out_second && out_zig.colour == 1
                                 && out_zig.iter[writer] == sweep.iterations);
          end
        end
      end
      live_words[b] += int'(pending[b][a] != '0) - int'(was_live);
      if (live_words[b] > peak_live) begin
        peak_live = live_words[b];
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reads: the word that fed each slot a valid lane uses
  // ---------------------------------------------------------------------------
  task automatic check_reads();
    zig_t z;
    z = in_zig;
    if (z.colour == 0 && !second && z.iter[first_on(z)] == 1) begin
      return;
    end

    // The first second-pass beats may read ahead of their own first-pass write;
    // the PE replaces them
    if (second && in_index - sweep.range < PeBypassBeats) begin
      return;
    end
    for (int b = 0; b < Banks; b++) begin
      int r;
      int p;
      int c;
      r = b / 2;
      p = b % 2;
      c = (z.on[r] || z.colour == 1) ? bank_position(z, r, p) : NoOwner;
      if (c == NoOwner || touched(z, c, r) == '0) begin
        continue;
      end

      // The first pass takes imports in place of a border slot
      if (!second && border_slot(c, r)) begin
        continue;
      end
      assert (read_seen[ReadLead][b])
      else $error("bank %0d not read for position %0d d %0d", b, c, d);
      assert (read_tile[ReadLead][b] == sweep.serial && read_owner[ReadLead][b] == c
              && read_d[ReadLead][b] == int'(d))
      else
        $error(
            "bank %0d read position %0d d %0d for position %0d d %0d",
            b,
            read_owner[ReadLead][b],
            read_d[ReadLead][b],
            c,
            d
        );
    end
  endtask

  function automatic int first_on(zig_t z);
    for (int r = 0; r < Rows; r++) begin
      if (z.on[r]) begin
        return r;
      end
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Cost ring
  // ---------------------------------------------------------------------------
  task automatic check_cost_writes();
    for (int g = 0; g < Rows / 2; g++) begin
      int     s;
      int     ring;
      longint key;
      if (!cost_write_en[g]) begin
        continue;
      end
      s    = 2 * g + int'(cost_write_addr[g][CostRingWidth]);
      ring = int'(cost_write_addr[g][CostRingWidth-1:0]);
      assert (cost_taken)
      else $error("cost RAM %0d written without a cost beat", g);
      assert (s == cost_row_q)
      else $error("cost beat of row %0d written to row %0d", cost_row_q, s);
      if (cost_owner[s][ring] >= 0 && cost_owner[s][ring] != cost_pair) begin
        key = cost_key(s, cost_owner[s][ring]);
        assert (!cost_left.exists(key) || cost_left[key] == 0)
        else
          $error(
              "cost row %0d word %0d: pair %0d overwritten by pair %0d with %0d reads left",
              s,
              ring,
              cost_owner[s][ring],
              cost_pair,
              cost_left[key]
          );
      end
      cost_owner[s][ring] = cost_pair;
      key = cost_key(s, cost_pair);
      if (!cost_left.exists(key)) begin
        cost_left[key] = cost_reads;
      end
    end
  endtask

  // Every lane of a zigzag has read its costs once the first pass is this close
  // to its end
  task automatic release_costs();
    zig_t z;
    z = in_zig;
    for (int r = 0; r < Rows; r++) begin
      if (z.on[r]) begin
        longint key;
        key = cost_key(r, pair_key(sweep.serial, z.col[r] / 2));
        assert (cost_left.exists(key) && cost_left[key] > 0)
        else
          $error("cost of row %0d column %0d read more often than its node updates", r, z.col[r]);
        if (cost_left.exists(key)) begin
          cost_left[key]--;
        end
      end
    end
  endtask

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on BLKSEQ */

  final begin
    $display("nodeplane checker: peak live message words in one bank %0d of %0d", peak_live,
             MsgBankDepth);
  end

endmodule
