// =============================================================================
// dgv_np_seq.sv
// Tile control, zigzag sequencer and beat pipeline
// =============================================================================

module dgv_np_seq
  import dgv_pkg::*;
  import dgv_np_pkg::*;
#(
    parameter int Rows    = NumPe,
    parameter int Credits = 4
) (
    input logic              clk,
    input logic              rst_n,
          dgv_tile_if.engine tile_port,

    // Queue slots freed in selection, every group drained, and every group
    // out of reset with its idle bit returned
    input logic credit_return,
    input logic groups_idle,
    input logic groups_ready,

    // Tile constants: the tile being swept, and the tile whose costs are taken
    output np_tile_t tile,
    output np_tile_t writer_tile,
    output logic     start,
    output logic     writer_reset,
    output logic     writer_next,
    output logic     promote,
    output logic     tile_active,
    output logic     flushing,

    // Cost ring flow
    input  logic                 writer_free,
    input  logic [PairWidth-1:0] pairs_in,
    output logic [PairWidth-1:0] pairs_freed,

    // Next zigzag, for the norm prefetch
    output logic    plan_valid,
    output np_zig_t plan_zig,
    output logic    launch,
    input  logic    prefetch_ready,
    input  logic    boundary_ready,

    // Cost reads
    output np_zig_t                             zig_cost,
    output logic                                fetch_a,
    output logic                                fetch_b,
    output logic     [$clog2(CostRamDepth)-1:0] fetch_addr,
    output np_beat_t                            beat_s2,
    output np_beat_t                            beat_s3,

    // Boundary reads and message reads
    output np_beat_t beat_s1,
    output np_zig_t  zig_s1,
    output np_zig_t  zig_s2,
    output np_zig_t  zig_s4,
    output np_beat_t beat_s4,

    // Presented beat, write-back beat and norm timing
    output np_beat_t                    beat_out,
    output logic     [DispIdxWidth-1:0] index_out,
    output np_zig_t                     zig_out,
    output np_beat_t                    beat_write,
    output np_zig_t                     zig_write,
    output logic     [   DiagWidth-1:0] capture_diag,
    output logic                        sample,

    // Per-zigzag fields of the beliefs
    output node_info_t info
);

  localparam int DrainExtra = 8 + PeNormLatency;
  localparam int DrainWidth = PeriodWidth + 2;

  typedef enum logic [1:0] {
    StateIdle,
    StateRun,
    StateWait,
    StateFlush
  } state_e;

  state_e                       state;
  logic     [   DrainWidth-1:0] drain;

  // ---------------------------------------------------------------------------
  // Tile constants
  // ---------------------------------------------------------------------------
  // A command is taken once every cost of the tile before it is in the ring, so
  // the cost channel runs ahead into the next tile while this one drains. Its
  // pairs follow the current tile's in the ring, from a running base.
  np_tile_t                     tile_next;
  np_tile_t                     next_tile;
  logic                         next_valid;
  logic                         accept;
  logic                         accept_now;
  logic                         accept_next;
  logic                         finish;
  logic                         sweep_start;
  logic     [CostRingWidth-1:0] ring_base;

  // Flush steers the sequencer a cycle late, which keeps the port off the
  // paths into every tile register. A command is never offered during a flush,
  // and a tile finishing in its first cycle reports no done.
  logic                         flush_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= tile_port.flush;
    end
  end

  assign finish = (state == StateWait) && !flush_q && (drain == '0) && groups_idle;
  assign tile_port.cmd_ready = groups_ready && !flush_q && !finish && ((state == StateIdle)
      || (((state == StateRun) || (state == StateWait)) && !next_valid && writer_free));
  assign accept = tile_port.cmd_valid && tile_port.cmd_ready;
  assign accept_now = accept && (state == StateIdle);
  assign accept_next = accept && (state != StateIdle);
  assign promote = finish && next_valid;
  assign sweep_start = accept_now || promote;

  always_comb begin
    tile_next = '0;
    tile_next.level = tile_port.cmd.level;
    tile_next.x0 = tile_port.cmd.x0;
    tile_next.y0 = tile_port.cmd.y0;
    tile_next.cols = tile_port.cmd.cols;
    tile_next.rows = tile_port.cmd.rows;
    tile_next.disp_range = tile_port.desc.disp_range;
    tile_next.iterations = tile_port.desc.iterations;
    tile_next.slope = tile_port.desc.slope;
    tile_next.trunc = tile_port.desc.trunc;
    tile_next.side = tile_port.cmd.side;
    tile_next.out_kind = tile_port.cmd.out_kind;
    tile_next.core_x0 = tile_port.cmd.core_x0;
    tile_next.core_x1 = tile_port.cmd.core_x1;
    tile_next.core_row0 = (RowWidth + 1)'(tile_port.cmd.core_y0 - tile_port.cmd.y0);
    tile_next.core_row1 = (RowWidth + 1)'(tile_port.cmd.core_y1 - tile_port.cmd.y0);
    tile_next.parity = tile_port.cmd.x0[0] ^ tile_port.cmd.y0[0];
    tile_next.record_beats = BndBeatWidth'((tile_port.desc.disp_range + 8'd8) >> 3);
    tile_next.overlap = tile_port.desc.overlap;
    tile_next.seeded = tile_port.cmd.seeded;
    tile_next.level_width = tile_port.cmd.level_width;
    tile_next.level_height = tile_port.cmd.level_height;
    tile_next.groups = GroupCntWidth'((tile_port.desc.disp_range + 8'd7) >> 3);
    tile_next.pairs = PairWidth'(({1'b0, tile_port.cmd.cols} + (XWidth + 1)'(1)) >> 1);
    tile_next.ring_base = ring_base;
    tile_next.last_front  = tile_port.cmd.cols[0]
        ? FrontWidth'(tile_port.cmd.cols) - 2 + FrontWidth'(tile_port.desc.iterations)
        : FrontWidth'(tile_port.cmd.cols) - 1 + FrontWidth'(tile_port.desc.iterations);
    tile_next.period      = PeriodWidth'({tile_port.desc.disp_range, 1'b0})
        + PeriodWidth'((PeNormLatency > PeNormSkew) ? PeNormLatency - PeNormSkew : 0);
  end

  always_ff @(posedge clk) begin
    if (accept_now) begin
      tile <= tile_next;
    end else if (promote) begin
      tile <= next_tile;
    end
    if (accept_next) begin
      next_tile <= tile_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_valid <= 1'b0;
      ring_base  <= '0;
    end else begin
      if (tile_port.flush || promote) begin
        next_valid <= 1'b0;
      end else if (accept_next) begin
        next_valid <= 1'b1;
      end
      if (accept) begin
        ring_base <= ring_base + CostRingWidth'(tile_next.pairs * PairWidth'(tile_next.groups));
      end
    end
  end

  assign start        = accept_now;
  assign writer_tile  = next_valid ? next_tile : tile;
  assign writer_reset = accept;
  assign writer_next  = next_valid;

  // ---------------------------------------------------------------------------
  // Zigzag order: fronts 1, 3, 5 ... and within a front levels from t_lo to t_hi
  // ---------------------------------------------------------------------------
  logic        [FrontWidth-1:0] front;
  logic        [ IterWidth-1:0] level;
  logic        [ DiagWidth-1:0] diag_base;
  logic                         prev_valid;
  logic        [FrontWidth-1:0] prev_front;
  logic        [ IterWidth-1:0] prev_level;
  logic                         plan;
  logic        [ IterWidth-1:0] level_high;
  logic        [ IterWidth-1:0] next_level_low;
  logic        [ DiagWidth-1:0] diag;
  logic                         follows_source;
  logic                         last_zig;
  logic signed [FrontWidth+1:0] next_low;

  always_comb begin
    logic [DiagWidth:0] diag_sum;
    level_high = (FrontWidth'(tile.iterations) < front + 1) ? tile.iterations : IterWidth'(front + 1);
    next_low = $signed({2'b00, front}) + 3 - $signed({2'b00, tile.cols});
    next_level_low = (next_low > 1) ? IterWidth'(next_low) : IterWidth'(1);
    diag_sum = (DiagWidth + 1)'(diag_base) + (DiagWidth + 1)'(level) - 1;
    diag       = (diag_sum > (DiagWidth + 1)'(tile.iterations))
        ? DiagWidth'(diag_sum - (DiagWidth + 1)'(tile.iterations) - (DiagWidth + 1)'(1))
        : DiagWidth'(diag_sum);
    follows_source = prev_valid && (prev_front + 2 == front) && (prev_level + 1 == level);
    last_zig = (front == tile.last_front) && (level == level_high);
  end

  np_zig_t zig;
  logic    zig_valid;

  dgv_np_addr u_addr (
      .clk           (clk),
      .rst_n         (rst_n),
      .tile          (tile),
      .plan          (plan),
      .front         (front),
      .level         (level),
      .level_high    (level_high),
      .diag          (diag),
      .follows_source(follows_source),
      .zig_valid     (zig_valid),
      .zig           (zig)
  );

  // ---------------------------------------------------------------------------
  // Launch
  // ---------------------------------------------------------------------------
  logic [PeriodWidth-1:0] wait_count;
  logic                   descending_next;
  logic [ CountWidth-1:0] updates;

  logic                   credit_ok;

  assign plan_valid = (state == StateRun) && zig_valid && !plan;
  assign plan_zig = zig;
  assign launch = plan_valid && !flush_q && (wait_count == '0) && credit_ok
      && (pairs_in >= zig.need_pairs) && (prefetch_ready || !zig.prefetch) && boundary_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= StateIdle;
      plan       <= 1'b0;
      wait_count <= '0;
      drain      <= '0;
      prev_valid <= 1'b0;
    end else begin
      plan <= sweep_start || (launch && !last_zig);
      if (wait_count != '0) begin
        wait_count <= wait_count - 1;
      end
      if (drain != '0) begin
        drain <= drain - 1;
      end

      unique case (state)
        StateIdle: begin
          if (accept_now) begin
            state      <= StateRun;
            prev_valid <= 1'b0;
          end
        end
        StateRun: begin
          if (flush_q) begin
            state <= StateFlush;
          end else if (launch) begin
            wait_count <= tile.period - 1;
            drain      <= DrainWidth'({tile.disp_range, 1'b0}) + DrainWidth'(DrainExtra);
            prev_valid <= 1'b1;
            if (last_zig) begin
              state <= StateWait;
            end
          end
        end
        StateWait: begin
          if (flush_q) begin
            state <= StateFlush;
          end else if (promote) begin
            state      <= StateRun;
            prev_valid <= 1'b0;
          end else if (finish) begin
            state <= StateIdle;
          end
        end
        default: begin
          if ((drain == '0) && groups_idle) begin
            state <= StateIdle;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (sweep_start) begin
      front           <= FrontWidth'(1);
      level           <= IterWidth'(1);
      diag_base       <= '0;
      descending_next <= 1'b0;
      updates         <= '0;
    end else if (launch) begin
      prev_front      <= front;
      prev_level      <= level;
      descending_next <= !descending_next;
      updates         <= updates + CountWidth'(zig.lanes);
      if (level != level_high) begin
        level <= level + 1;
      end else begin
        front     <= front + 2;
        level     <= next_level_low;
        diag_base <= (diag_base == '0) ? DiagWidth'(tile.iterations) : diag_base - 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Selection credits
  // ---------------------------------------------------------------------------
  // A zigzag with final nodes takes a queue slot in selection, so it starts
  // only with a credit in hand. The column parities that hold final rows are
  // the OR of the stage-4 row rule over the lanes of each parity, and follow
  // the tile a cycle late, which is before its first launch.
  localparam int CreditWidth = $clog2(Credits + 1);

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic final_row(input int r, input np_tile_t t);
    logic [RowWidth:0] row;
    row = (RowWidth + 1)'(r);
    return (r < Rows) && (row < t.rows) && (row >= t.core_row0) && (row <= t.core_row1)
        && (t.out_kind != OutNone);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [CreditWidth-1:0] credits;
  logic [            1:0] final_cols;
  logic                   zig_final;
  logic                   credit_take;

  always_ff @(posedge clk) begin
    logic [1:0] any_row;
    any_row = '0;
    for (int r = 0; r < NumPe; r++) begin
      any_row[r[0]^tile.parity] |= final_row(r, tile);
    end
    final_cols <= any_row;
  end

  assign zig_final   = zig.final_level && ((zig.col_ok & zig.core_col & final_cols) != '0);
  assign credit_ok   = !zig_final || (credits != '0);
  assign credit_take = launch && zig_final;

  always_ff @(posedge clk) begin
    if (!rst_n || flushing) begin
      credits <= CreditWidth'(Credits);
    end else begin
      credits <= credits + CreditWidth'(credit_return) - CreditWidth'(credit_take);
    end
  end

  assign tile_active = (state == StateRun) || (state == StateWait);
  assign flushing    = (state == StateFlush) || tile_port.flush;

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------
  logic done_q;

  assign tile_port.idle = (state == StateIdle) && groups_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= finish && !tile_port.flush;
    end
  end

  // A tile that finished in the cycle before a flush is masked at the port
  assign tile_port.done = done_q && !tile_port.flush;

  always_ff @(posedge clk) begin
    if (finish) begin
      tile_port.updates <= updates;
    end
  end

  // ---------------------------------------------------------------------------
  // Cost prefetch of the first disparity group, two cycles ahead of the beats
  // ---------------------------------------------------------------------------
  logic                  pre_fetch;
  logic                  pre_load;
  logic [GroupWidth-1:0] pre_group;

  assign pre_group = descending_next ? GroupWidth'((tile.disp_range - DispCntWidth'(1)) >> 3) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pre_fetch <= 1'b0;
      pre_load  <= 1'b0;
    end else begin
      pre_fetch <= launch;
      pre_load  <= pre_fetch;
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      zig_cost            <= zig;
      zig_cost.descending <= descending_next;
      zig_cost.tile_last  <= last_zig;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat generator (stage 0)
  // ---------------------------------------------------------------------------
  np_beat_t                    beat_s0;
  logic     [DispIdxWidth-1:0] index_s0;
  np_zig_t                     zig_s0;
  logic                        pass_end;

  assign pass_end = (index_s0 == DispIdxWidth'(tile.disp_range - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_s0.valid <= 1'b0;
    end else if (pre_load) begin
      beat_s0.valid <= 1'b1;
    end else if (beat_s0.valid && pass_end && beat_s0.second) begin
      beat_s0.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pre_load) begin
      zig_s0             <= zig_cost;
      beat_s0.first      <= 1'b1;
      beat_s0.last       <= 1'b0;
      beat_s0.second     <= 1'b0;
      beat_s0.descending <= zig_cost.descending;
      beat_s0.d          <= zig_cost.descending ? DispIdxWidth'(tile.disp_range - 1) : '0;
      index_s0           <= '0;
    end else if (beat_s0.valid) begin
      beat_s0.first <= 1'b0;
      if (pass_end) begin
        beat_s0.second     <= 1'b1;
        beat_s0.descending <= !beat_s0.descending;
        index_s0           <= '0;
      end else begin
        index_s0     <= index_s0 + 1;
        beat_s0.d    <= beat_s0.descending ? beat_s0.d - 1 : beat_s0.d + 1;
        beat_s0.last <= beat_s0.second && (index_s0 == DispIdxWidth'(tile.disp_range - 2));
      end
    end
  end

  // Later groups of the first pass are fetched on the beat that enters them.
  // The fetch is decided from the beat before, so that the RAM address leaves a
  // register: the even row of each cost RAM reads first, the odd row a cycle
  // later with the same group.
  logic                  next_change;
  logic [GroupWidth-1:0] next_group;
  logic                  fetch_a_next;
  logic [GroupWidth-1:0] group_a_next;
  logic [GroupWidth-1:0] group_a;

  assign next_change = beat_s0.valid && !beat_s0.second && !pass_end
      && (beat_s0.descending ? (beat_s0.d[2:0] == 3'b000) : (beat_s0.d[2:0] == 3'b111));
  assign next_group = beat_s0.descending ? beat_s0.d[DispIdxWidth-1:3] - 1
      : beat_s0.d[DispIdxWidth-1:3] + 1;
  assign fetch_a_next = launch || next_change;
  assign group_a_next = launch ? pre_group : next_group;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_a <= 1'b0;
      fetch_b <= 1'b0;
    end else begin
      fetch_a <= fetch_a_next;
      fetch_b <= fetch_a;
    end
  end

  always_ff @(posedge clk) begin
    group_a <= group_a_next;
    if (fetch_a_next) begin
      fetch_addr <= {
        1'b0,
        (launch ? zig.pair_base[tile.parity] : zig_cost.pair_base[tile.parity])
          + CostRingWidth'(group_a_next)
      };
    end else begin
      fetch_addr <= {1'b1, zig_cost.pair_base[!tile.parity] + CostRingWidth'(group_a)};
    end
  end

  // Cost columns are released once the last zigzag of a front has read them,
  // and all of them after the tile's last first pass
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pairs_freed <= '0;
    end else if (sweep_start || flushing) begin
      pairs_freed <= '0;
    end else if (beat_s0.valid && !beat_s0.second && pass_end && zig_s0.step_last) begin
      pairs_freed <= zig_s0.tile_last ? tile.pairs : zig_s0.free_pairs;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat pipeline (stages 1 to 4 and the presented beat) with the zigzag of
  // each stage
  // ---------------------------------------------------------------------------
  np_beat_t [5:1] stage_beat;
  np_zig_t  [5:1] stage_zig;

  dgv_np_stage_line #(
      .Stages  (5),
      .ZigWidth($bits(np_zig_t))
  ) u_stages (
      .clk    (clk),
      .rst_n  (rst_n),
      .beat_in(beat_s0),
      .zig_in (zig_s0),
      .beat   (stage_beat),
      .zig    (stage_zig)
  );

  assign beat_s1  = stage_beat[1];
  assign beat_s2  = stage_beat[2];
  assign beat_s3  = stage_beat[3];
  assign beat_s4  = stage_beat[4];
  assign beat_out = stage_beat[5];
  assign zig_s1   = stage_zig[1];
  assign zig_s2   = stage_zig[2];
  assign zig_s4   = stage_zig[4];
  assign zig_out  = stage_zig[5];

  // The zigzag of stage 3 only feeds stage 4
  logic unused_zig_s3;

  assign unused_zig_s3 = ^stage_zig[3];

  // Index of each stage's beat, of which only the presented beat's is read
  logic [5:1][DispIdxWidth-1:0] index_line;
  logic                         unused_index;

  dgv_np_delay #(
      .Width(DispIdxWidth),
      .Depth(5)
  ) u_index_line (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (index_s0),
      .tap  (index_line)
  );

  assign index_out    = index_line[5];
  assign unused_index = ^index_line[4:1];

  // ---------------------------------------------------------------------------
  // Per-zigzag fields of the presented beat
  // ---------------------------------------------------------------------------
  logic start_s4;

  assign start_s4 = beat_s4.valid && beat_s4.first;

  always_ff @(posedge clk) begin
    if (start_s4) begin
      for (int r = 0; r < NumPe; r++) begin
        logic odd;
        logic core_row;
        odd      = r[0] ^ tile.parity;
        core_row = final_row(r, tile);
        info.col_odd[r] <= odd;
        info.final_node[r] <= core_row && zig_s4.final_level && zig_s4.col_ok[odd]
            && zig_s4.core_col[odd];
      end
      info.level  <= tile.level;
      info.x_left <= zig_s4.x_left;
      info.y0     <= tile.y0;
    end
  end

  // ---------------------------------------------------------------------------
  // Norm sample point and the beat seen again at the message write-back
  // ---------------------------------------------------------------------------
  logic     [PeNormSkew+1:1] sample_line;
  np_beat_t [PeMsgLatency:1] write_line;

  dgv_np_delay #(
      .Depth     (PeNormSkew + 1),
      .ResetWidth(1)
  ) u_sample_line (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (start_s4),
      .tap  (sample_line)
  );

  assign sample = sample_line[PeNormSkew+1];

  // Tap k holds the presented beat k cycles later
  dgv_np_delay #(
      .Width     ($bits(np_beat_t)),
      .Depth     (PeMsgLatency),
      .ResetWidth(1)
  ) u_write_line (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (beat_out),
      .tap  (write_line)
  );

  assign beat_write = write_line[PeMsgLatency];

  always_ff @(posedge clk) begin
    if (write_line[PeMsgLatency-1].valid && write_line[PeMsgLatency-1].first) begin
      zig_write <= zig_out;
    end
    if (beat_out.valid && beat_out.last) begin
      capture_diag <= zig_out.diag;
    end
  end

endmodule
