// =============================================================================
// tb_nodeplane_pe.sv
// Behavioural PE: tags every write, checks every read
// =============================================================================

/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module tb_nodeplane_pe
  import dgv_pkg::*;
  import tb_nodeplane_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    dgv_pe_if.pe pe,
    input tile_t tile,
    input bit    checking
);

  localparam int Slots = 64;

  typedef logic [NumPe-1:0][NumEdges-1:0][MsgWidth-1:0] lanes_t;

  // Out beats and norms waiting for their cycle
  bit                                      out_due             [Slots];
  bit                                      out_second_at       [Slots];
  logic   [DispIdxWidth-1:0]               out_d_at            [Slots];
  logic   [       NumPe-1:0]               out_lanes_at        [Slots];
  lanes_t                                  out_msg_at          [Slots];
  bit                                      norm_due            [Slots];
  lanes_t                                  norm_at             [Slots];

  // Zigzag being received
  int                                      lane_x              [NumPe];
  int                                      lane_y              [NumPe];
  int                                      lane_iter           [NumPe];
  logic   [       NumPe-1:0]               lane_on;
  logic   [       NumPe-1:0][NumEdges-1:0] zero_edge;
  int                                      beat_index;
  bit                                      zig_open;
  bit                                      zig_descending;
  bit                                      have_previous;
  bit                                      previous_descending;
  int                                      first_cycle;
  int                                      previous_tile;
  int                                      previous_front;
  int                                      cycle;

  function automatic bit leaves_tile(int x, int y, int edge_index);
    int nx;
    int ny;
    nx = x + step_x(edge_index);
    ny = y + step_y(edge_index);
    return (nx < tile.x0) || (nx >= tile.x0 + tile.cols) || (ny < tile.y0)
        || (ny >= tile.y0 + tile.rows);
  endfunction

  function automatic bit carries_zero(int x, int y, int edge_index);
    return leaves_tile(x, y, edge_index) && (side_e'(tile.side[edge_index]) == SideZero);
  endfunction

  // Message or norm (index disp_range) on an edge that crosses the tile border
  function automatic logic [MsgWidth-1:0] border_value(int x, int y, int edge_index, int index);
    if (side_e'(tile.side[edge_index]) == SideImport) begin
      return import_value(x, y, edge_index, index, tile.disp_range);
    end
    return '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Start of a zigzag
  // ---------------------------------------------------------------------------
  task automatic open_zigzag();
    int colour;
    int x_left;
    colour = -1;
    x_left = int'($signed({1'b0, pe.info.x_left}));
    if (pe.info.x_left == '1) begin
      x_left = -1;
    end

    if (zig_open && beat_index != 2 * tile.disp_range) begin
      fail($sformatf("zigzag started after %0d beats", beat_index));
    end
    if (have_previous && previous_tile == tile.id) begin
      if (pe.descending == previous_descending) begin
        fail("first pass direction did not alternate");
      end
    end else begin
      tile_first_cycle = cycle;
    end
    previous_tile       = tile.id;
    previous_descending = pe.descending;
    zig_descending      = pe.descending;
    beat_index          = 0;
    zig_open            = 1;
    zigzags++;

    if (int'(pe.disp_range) != tile.disp_range || int'(pe.slope) != tile.slope
        || int'(pe.trunc) != tile.trunc) begin
      fail("disp_range, slope or trunc differ from the descriptor");
    end
    if (int'(pe.info.level) != tile.level || int'(pe.info.y0) != tile.y0) begin
      fail("info level or y0 wrong");
    end

    for (int r = 0; r < NumPe; r++) begin
      int x;
      int y;
      bit in_tile;
      bit final_expected;
      int key;
      x = x_left + int'(pe.info.col_odd[r]);
      y = tile.y0 + r;
      in_tile = (r < tile.rows) && (x >= tile.x0) && (x < tile.x0 + tile.cols);
      lane_x[r]    = x;
      lane_y[r]    = y;
      lane_on[r]   = in_tile;
      lane_iter[r] = 0;
      zero_edge[r] = pe.edge_zero[r];
      if (pe.lane_valid[r] !== in_tile) begin
        fail($sformatf(
             "lane %0d valid %b, node (%0d, %0d) in tile %b", r, pe.lane_valid[r], x, y, in_tile));
      end
      if (r > 0 && pe.info.col_odd[r] == pe.info.col_odd[r-1]) begin
        fail("col_odd does not alternate by row");
      end
      if (!in_tile) begin
        if (pe.info.final_node[r]) begin
          fail($sformatf("final_node on invalid lane %0d", r));
        end
        continue;
      end
      if (colour < 0) begin
        colour = (x + y) % 2;
      end else if ((x + y) % 2 != colour) begin
        fail("nodes of both colours in one zigzag");
      end
      key = node_key(x, y);
      if (!updates.exists(key)) begin
        updates[key] = 0;
      end
      lane_iter[r] = 2 * updates[key] + colour + 1;
      if (checking) begin
        updates[key]++;
        update_total++;
      end
      if (lane_iter[r] > tile.iterations) begin
        fail($sformatf("node (%0d, %0d) updated in iteration %0d", x, y, lane_iter[r]));
      end
      for (int j = 0; j < NumEdges; j++) begin
        if (pe.edge_zero[r][j] !== carries_zero(x, y, j)) begin
          fail($sformatf("node (%0d, %0d) edge %0d zero %b", x, y, j, pe.edge_zero[r][j]));
        end
      end
      final_expected = (lane_iter[r] >= tile.iterations - 1) && (x >= tile.core_x0)
          && (x <= tile.core_x1) && (y >= tile.core_y0) && (y <= tile.core_y1)
          && (tile.out_kind != OutNone);
      if (pe.info.final_node[r] !== final_expected) begin
        fail(
            $sformatf(
            "node (%0d, %0d) iteration %0d final_node %b", x, y, lane_iter[r], pe.info.final_node[r]
            ));
      end
    end

    // Level t of front F holds iteration t in columns F - t and F - t + 1
    for (int r = 0; r < NumPe; r++) begin
      if (lane_on[r]) begin
        int front;
        front = x_left - tile.x0 + lane_iter[r];
        if (have_previous && previous_tile == tile.id) begin
          intervals.push_back(cycle - first_cycle);
          if (front == previous_front) begin
            step_intervals.push_back(cycle - first_cycle);
          end
        end
        previous_front = front;
        break;
      end
    end
    have_previous = 1;
    previous_tile = tile.id;
    first_cycle   = cycle;
  endtask

  // ---------------------------------------------------------------------------
  // Checks of one beat
  // ---------------------------------------------------------------------------
  task automatic check_beat();
    int index;
    bit second;
    bit descending;
    int d;
    second     = (beat_index >= tile.disp_range);
    index      = second ? beat_index - tile.disp_range : beat_index;
    descending = second ? !zig_descending : zig_descending;
    d          = descending ? tile.disp_range - 1 - index : index;

    if (pe.second !== second || pe.first !== (beat_index == 0)
        || pe.last !== (beat_index == 2 * tile.disp_range - 1) || pe.descending !== descending
        || int'(pe.d) != d) begin
      fail($sformatf(
           "beat %0d: second %b first %b last %b descending %b d %0d",
           beat_index,
           pe.second,
           pe.first,
           pe.last,
           pe.descending,
           pe.d
           ));
    end

    for (int r = 0; r < NumPe; r++) begin
      if (!lane_on[r]) begin
        continue;
      end
      if (!second && int'(pe.cost[r]) != cost_of(tile.level, lane_x[r], lane_y[r], d)) begin
        fail($sformatf(
             "cost of (%0d, %0d) d %0d: %0d, expected %0d",
             lane_x[r],
             lane_y[r],
             d,
             pe.cost[r],
             cost_of(
                 tile.level, lane_x[r], lane_y[r], d
             )
             ));
      end
      for (int j = 0; j < NumEdges; j++) begin
        logic [MsgWidth-1:0] expected;
        if (zero_edge[r][j]) begin
          continue;
        end
        if (!second && leaves_tile(lane_x[r], lane_y[r], j)) begin
          expected = border_value(lane_x[r], lane_y[r], j, d);
        end else if (!second) begin
          expected = (lane_iter[r] == 1) ? '0 : tag(
              KindFinal,
              lane_x[r] + step_x(
                  j
              ),
              lane_y[r] + step_y(
                  j
              ),
              opposite(
                  j
              ),
              lane_iter[r] - 1,
              d
          );
        end else if (index >= PeBypassBeats) begin
          expected = tag(KindForward, lane_x[r], lane_y[r], j, lane_iter[r], d);
        end else begin
          continue;
        end
        if (pe.msg[r][j] !== expected) begin
          fail($sformatf(
               "node (%0d, %0d) iteration %0d %s edge %0d d %0d: msg %h, expected %h",
               lane_x[r],
               lane_y[r],
               lane_iter[r],
               second ? "second" : "first",
               j,
               d,
               pe.msg[r][j],
               expected
               ));
        end
      end
    end
  endtask

  task automatic check_norms();
    for (int r = 0; r < NumPe; r++) begin
      if (!lane_on[r]) begin
        continue;
      end
      for (int j = 0; j < NumEdges; j++) begin
        logic [NormWidth-1:0] expected;
        if (zero_edge[r][j]) begin
          continue;
        end
        if (leaves_tile(lane_x[r], lane_y[r], j)) begin
          expected = border_value(lane_x[r], lane_y[r], j, tile.disp_range);
        end else begin
          expected = (lane_iter[r] == 1) ? '0 : tag(
              KindNorm,
              lane_x[r] + step_x(
                  j
              ),
              lane_y[r] + step_y(
                  j
              ),
              opposite(
                  j
              ),
              lane_iter[r] - 1,
              0
          );
        end
        if (pe.norm[r][j] !== expected) begin
          fail($sformatf(
               "node (%0d, %0d) iteration %0d edge %0d: norm %h, expected %h",
               lane_x[r],
               lane_y[r],
               lane_iter[r],
               j,
               pe.norm[r][j],
               expected
               ));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Outputs: tagged values after the contract latencies
  // ---------------------------------------------------------------------------
  task automatic schedule_outputs();
    int     slot;
    lanes_t values;
    bit     second;
    int     d;
    second = pe.second;
    d      = int'(pe.d);
    for (int r = 0; r < NumPe; r++) begin
      for (int j = 0; j < NumEdges; j++) begin
        values[r][j] = lane_on[r] ? tag(second ? KindFinal : KindForward, lane_x[r], lane_y[r], j,
                                        lane_iter[r], d) : MsgWidth'($urandom);
      end
    end
    slot                = (cycle + PeMsgLatency) % Slots;
    out_due[slot]       = 1;
    out_second_at[slot] = second;
    out_d_at[slot]      = pe.d;
    out_lanes_at[slot]  = lane_on;
    out_msg_at[slot]    = values;

    if (pe.last) begin
      for (int r = 0; r < NumPe; r++) begin
        for (int j = 0; j < NumEdges; j++) begin
          values[r][j] = lane_on[r] ? tag(KindNorm, lane_x[r], lane_y[r], j, lane_iter[r], 0) :
              NormWidth'($urandom);
        end
      end
      slot = (cycle + PeNormLatency) % Slots;
      norm_due[slot] = 1;
      norm_at[slot] = values;
    end
  endtask

  // cycle counts clock edges; inputs seen at an edge belong to the cycle before it
  always @(posedge clk) begin
    int slot;
    if (!rst_n) begin
      cycle    = 0;
      zig_open = 0;
      have_previous = 0;
      for (int s = 0; s < Slots; s++) begin
        out_due[s]  = 0;
        norm_due[s] = 0;
      end
      pe.out_valid  <= 1'b0;
      pe.norm_valid <= 1'b0;
    end else begin
      if (pe.valid) begin
        if (pe.first) begin
          open_zigzag();
        end
        if (checking) begin
          check_beat();
        end
        schedule_outputs();
        beat_index++;
      end
      if (zig_open && checking && cycle == first_cycle + PeNormSkew) begin
        check_norms();
      end

      cycle     = cycle + 1;
      now_cycle = cycle;
      slot      = cycle % Slots;
      pe.out_valid      <= out_due[slot];
      pe.out_second     <= out_second_at[slot];
      pe.out_d          <= out_d_at[slot];
      pe.out_lane_valid <= out_lanes_at[slot];
      pe.out_msg        <= out_msg_at[slot];
      pe.norm_valid     <= norm_due[slot];
      pe.out_norm       <= norm_at[slot];
      out_due[slot]  = 0;
      norm_due[slot] = 0;
    end
  end

endmodule
