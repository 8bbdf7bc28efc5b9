// =============================================================================
// dgv_boundary_checker.sv
// Assertions on the boundary unit
// =============================================================================

module dgv_boundary_checker
  import dgv_pkg::*;
#(
    parameter int ReadTagWidth = 8
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Tile command and completion
    input logic                         cmd_valid,
    input logic                         cmd_ready,
    input tile_cmd_t                    cmd,
    input logic      [DispCntWidth-1:0] disp_range,
    input logic                         done,
    input logic                         export_start,

    // Store streams
    input logic                 vert_valid,
    input logic                 vert_ready,
    input logic                 vert_side,
    input logic  [RowWidth-1:0] vert_pos,
    input logic  [         4:0] vert_beat,
    input logic                 horiz_valid,
    input logic                 horiz_ready,
    input logic                 horiz_side,
    input logic  [  XWidth-1:0] horiz_pos,
    input logic  [         4:0] horiz_beat,
    input logic                 seed_valid,
    input logic                 seed_ready,
    input logic  [  XWidth-1:0] seed_col,
    input logic                 exp_valid,
    input logic                 exp_ready,
    input edge_e                exp_side,
    input logic  [  XWidth-1:0] exp_pos,
    input logic  [         4:0] exp_beat,
    input logic                 exp_last,

    // Read port
    input logic                     rd_req_valid,
    input logic                     rd_req_ready,
    input addr_t                    rd_req_addr,
    input logic  [             4:0] rd_req_beats,
    input logic  [ReadTagWidth-1:0] rd_req_tag,
    input logic                     rd_data_valid,
    input logic                     rd_data_last,
    input logic  [ReadTagWidth-1:0] rd_data_tag,

    // Write port
    input logic                     wr_req_valid,
    input logic                     wr_req_ready,
    input addr_t                    wr_req_addr,
    input logic  [             4:0] wr_req_beats,
    input logic                     wr_data_valid,
    input logic                     wr_data_ready,
    input logic                     wr_data_last,
    input logic  [AxiStrbWidth-1:0] wr_strb
);

  localparam int PageBits = 12;
  localparam int BeatBits = 4;
  localparam int ReadTags = 1 << ReadTagWidth;
  localparam int PlanDepth = 8;
  localparam int PlanWidth = $clog2(PlanDepth);
  localparam int BeatCount = 20;

  default clocking @(posedge clk);
  endclocking

  // Attempts start once every sampled value is from out of reset
  logic settled;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  default disable iff (!rst_n || !settled || flush);

  // ---------------------------------------------------------------------------
  // Tile handshake
  // ---------------------------------------------------------------------------
  a_known_command :
  assert property (!$isunknown({cmd_ready, done}))
  else $error("cmd_ready or done unknown");

  a_flush_refuses :
  assert property (disable iff (!rst_n) flush |-> !cmd_ready && !done)
  else $error("command taken or tile done during a flush");

  // ---------------------------------------------------------------------------
  // Store streams
  // ---------------------------------------------------------------------------
  a_vertical_held :
  assert property (vert_valid && !vert_ready |=> vert_valid && $stable(
      {vert_side, vert_pos, vert_beat}
  ))
  else $error("vertical record beat withdrawn or changed before it was taken");

  a_horizontal_held :
  assert property (horiz_valid && !horiz_ready |=> horiz_valid && $stable(
      {horiz_side, horiz_pos, horiz_beat}
  ))
  else $error("horizontal record beat withdrawn or changed before it was taken");

  a_seed_held :
  assert property (seed_valid && !seed_ready |=> seed_valid && $stable(seed_col))
  else $error("seed column withdrawn or changed before it was taken");

  a_known_streams :
  assert property (!$isunknown({vert_valid, horiz_valid, seed_valid, exp_ready}))
  else $error("stream valid or ready unknown");

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------
  logic [ReadTags-1:0]      tag_busy;
  logic [ReadTags-1:0][4:0] tag_left;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      tag_busy <= '0;
    end else begin
      if (rd_data_valid) begin
        tag_left[rd_data_tag] <= tag_left[rd_data_tag] - 1'b1;
        if (rd_data_last) tag_busy[rd_data_tag] <= 1'b0;
      end
      if (rd_req_valid && rd_req_ready) begin
        tag_busy[rd_req_tag] <= 1'b1;
        tag_left[rd_req_tag] <= rd_req_beats;
      end
    end
  end

  a_read_held :
  assert property (rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      {rd_req_addr, rd_req_beats, rd_req_tag}
  ))
  else $error("read request withdrawn or changed before it was taken");

  a_read_shape :
  assert property (rd_req_valid |-> rd_req_beats >= 5'd1 && rd_req_beats <= 5'(MaxBurstBeats)
                                    && rd_req_addr[BeatBits-1:0] == '0)
  else $error("read request of %0d beats at %h", rd_req_beats, rd_req_addr);

  a_read_page :
  assert property (rd_req_valid |-> (PageBits - BeatBits + 1)'(rd_req_addr[PageBits-1:BeatBits])
                                    + (PageBits - BeatBits + 1)'(rd_req_beats)
                                    <= (PageBits - BeatBits + 1)'(1 << (PageBits - BeatBits)))
  else $error("read request at %h crosses a 4 KB boundary", rd_req_addr);

  a_read_tag_free :
  assert property (rd_req_valid && rd_req_ready |-> !tag_busy[rd_req_tag])
  else $error("read tag %0d issued while in flight", rd_req_tag);

  a_read_beat_tag :
  assert property (rd_data_valid |-> tag_busy[rd_data_tag])
  else $error("read beat for tag %0d, which has no read in flight", rd_data_tag);

  a_read_last :
  assert property (rd_data_valid |-> rd_data_last == (tag_left[rd_data_tag] == 5'd1))
  else $error("read last flag of tag %0d with %0d beats left", rd_data_tag, tag_left[rd_data_tag]);

  // ---------------------------------------------------------------------------
  // Write port
  // ---------------------------------------------------------------------------
  // Lengths of the requests taken, in order, and the beats of the head one sent
  logic [PlanDepth-1:0][4:0] request_beats;
  logic [  PlanWidth:0]      request_head;
  logic [  PlanWidth:0]      request_tail;
  logic [          4:0]      beats_sent;
  logic                      request_open;

  assign request_open = request_head != request_tail;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      request_head <= '0;
      request_tail <= '0;
      beats_sent   <= '0;
    end else begin
      if (wr_req_valid && wr_req_ready) begin
        request_beats[request_tail[PlanWidth-1:0]] <= wr_req_beats;
        request_tail <= request_tail + 1'b1;
      end
      if (wr_data_valid && wr_data_ready) begin
        beats_sent <= beats_sent + 1'b1;
        if (wr_data_last) begin
          beats_sent   <= '0;
          request_head <= request_head + 1'b1;
        end
      end
    end
  end

  a_write_held :
  assert property (wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(
      {wr_req_addr, wr_req_beats}
  ))
  else $error("write request withdrawn or changed before it was taken");

  a_write_shape :
  assert property (wr_req_valid |-> wr_req_beats >= 5'd1 && wr_req_beats <= 5'(MaxBurstBeats)
                                    && wr_req_addr[BeatBits-1:0] == '0)
  else $error("write request of %0d beats at %h", wr_req_beats, wr_req_addr);

  a_write_page :
  assert property (wr_req_valid |-> (PageBits - BeatBits + 1)'(wr_req_addr[PageBits-1:BeatBits])
                                    + (PageBits - BeatBits + 1)'(wr_req_beats)
                                    <= (PageBits - BeatBits + 1)'(1 << (PageBits - BeatBits)))
  else $error("write request at %h crosses a 4 KB boundary", wr_req_addr);

  a_write_data_after_request :
  assert property (wr_data_valid |-> request_open)
  else $error("write beat without a request it belongs to");

  a_write_data_held :
  assert property (wr_data_valid && !wr_data_ready |=> wr_data_valid && $stable(wr_data_last))
  else $error("write beat withdrawn or changed before it was taken");

  a_write_last :
  assert property (wr_data_valid && request_open |-> wr_data_last
                   == (beats_sent + 1'b1 == request_beats[request_head[PlanWidth-1:0]]))
  else
    $error(
        "write last flag after %0d beats of a %0d-beat request",
        beats_sent + 1'b1,
        request_beats[request_head[PlanWidth-1:0]]
    );

  a_write_strobes :
  assert property (wr_data_valid |-> wr_strb == '1)
  else $error("export beat with partial strobes");

  // ---------------------------------------------------------------------------
  // Export beats of each tile
  // ---------------------------------------------------------------------------
  // The beats a command implies are queued as it is taken and compared when
  // the export part starts its tile and when its last side ends
  logic [PlanDepth-1:0][BeatCount-1:0] plan_beats;
  logic [PlanDepth-1:0][ NumEdges-1:0] plan_sides;
  logic [PlanDepth-1:0][   XWidth-1:0] plan_rows;
  logic [PlanDepth-1:0][   XWidth-1:0] plan_cols;
  logic [PlanWidth-1:0]                plan_head;
  logic [PlanWidth-1:0]                plan_tail;
  logic [          4:0]                record_beats;
  logic [BeatCount-1:0]                beats_due;
  logic [ NumEdges-1:0]                sides_due;
  logic [ NumEdges-1:0][   XWidth-1:0] records_due;
  logic [ NumEdges-1:0][   XWidth-1:0] next_pos;
  logic [ NumEdges-1:0][          4:0] next_beat;
  logic [BeatCount-1:0]                beats_seen;
  logic                                exp_take;

  assign record_beats = 5'(({1'b0, disp_range} + 9'd8) >> 3);
  assign exp_take     = exp_valid && exp_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      plan_head <= '0;
      plan_tail <= '0;
    end else begin
      if (cmd_valid && cmd_ready) begin
        logic [BeatCount-1:0] beats;
        logic [ NumEdges-1:0] sides;
        beats = '0;
        for (int side = 0; side < NumEdges; side++) begin
          sides[side] = side_exports(cmd.out_kind, cmd.side[side]);
          if (sides[side]) begin
            beats = beats + BeatCount'(record_beats) * ((edge_e'(side) == EdgeEast || edge_e'(side) == EdgeWest)
                  ? BeatCount'(cmd.rows) : BeatCount'(cmd.cols));
          end
        end
        plan_beats[plan_tail] <= beats;
        plan_sides[plan_tail] <= sides;
        plan_rows[plan_tail]  <= XWidth'(cmd.rows);
        plan_cols[plan_tail]  <= cmd.cols;
        plan_tail             <= plan_tail + 1'b1;
      end
      if (export_start) plan_head <= plan_head + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      sides_due  <= '0;
      beats_seen <= '0;
    end else if (export_start) begin
      beats_due  <= plan_beats[plan_head];
      sides_due  <= plan_sides[plan_head];
      beats_seen <= '0;
      for (int side = 0; side < NumEdges; side++) begin
        records_due[side] <= (edge_e'(side) == EdgeEast || edge_e'(side) == EdgeWest) ? plan_rows[plan_head]
                                                                     : plan_cols[plan_head];
        next_pos[side] <= '0;
        next_beat[side] <= '0;
      end
    end else if (exp_take) begin
      beats_seen <= beats_seen + 1'b1;
      next_beat[exp_side] <= next_beat[exp_side] + 1'b1;
      if (next_beat[exp_side] == record_beats - 1'b1) begin
        next_beat[exp_side] <= '0;
        next_pos[exp_side]  <= next_pos[exp_side] + 1'b1;
      end
      if (exp_last) sides_due[exp_side] <= 1'b0;
    end
  end

  a_export_side :
  assert property (exp_take |-> sides_due[exp_side])
  else $error("export beat of side %0d, which the tile does not export", exp_side);

  a_export_order :
  assert property (exp_take |-> exp_pos == next_pos[exp_side] && exp_beat == next_beat[exp_side])
  else
    $error(
        "export beat %0d of record %0d on side %0d, expected beat %0d of record %0d",
        exp_beat,
        exp_pos,
        exp_side,
        next_beat[exp_side],
        next_pos[exp_side]
    );

  a_export_last :
  assert property (exp_take |-> exp_last == (next_pos[exp_side] == records_due[exp_side] - 1'b1
                                             && next_beat[exp_side] == record_beats - 1'b1))
  else $error("export last flag on record %0d of side %0d", exp_pos, exp_side);

  a_export_count :
  assert property (exp_take && exp_last && ((sides_due & ~(NumEdges'(1) << exp_side)) == '0)
                   |-> beats_seen + 1'b1 == beats_due)
  else $error("tile exported %0d beats, its command implies %0d", beats_seen + 1'b1, beats_due);

  a_export_started :
  assert property (export_start |-> sides_due == '0)
  else $error("export tile started before the last one ended");

  logic unused_inputs;
  assign unused_inputs = ^{vert_pos, horiz_pos, cmd};

endmodule

bind dgv_boundary dgv_boundary_checker #(
    .ReadTagWidth(ReadTagWidth)
) u_boundary_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (tile.flush),
    .cmd_valid    (tile.cmd_valid),
    .cmd_ready    (tile.cmd_ready),
    .cmd          (tile.cmd),
    .disp_range   (tile.desc.disp_range),
    .done         (tile.done),
    .export_start (part_start[3]),
    .vert_valid   (bnd.vert_valid),
    .vert_ready   (bnd.vert_ready),
    .vert_side    (bnd.vert_side),
    .vert_pos     (bnd.vert_pos),
    .vert_beat    (bnd.vert_beat),
    .horiz_valid  (bnd.horiz_valid),
    .horiz_ready  (bnd.horiz_ready),
    .horiz_side   (bnd.horiz_side),
    .horiz_pos    (bnd.horiz_pos),
    .horiz_beat   (bnd.horiz_beat),
    .seed_valid   (bnd.seed_valid),
    .seed_ready   (bnd.seed_ready),
    .seed_col     (bnd.seed_col),
    .exp_valid    (bnd.exp_valid),
    .exp_ready    (bnd.exp_ready),
    .exp_side     (bnd.exp_side),
    .exp_pos      (bnd.exp_pos),
    .exp_beat     (bnd.exp_beat),
    .exp_last     (bnd.exp_last),
    .rd_req_valid (rd.req_valid),
    .rd_req_ready (rd.req_ready),
    .rd_req_addr  (rd.req_addr),
    .rd_req_beats (rd.req_beats),
    .rd_req_tag   (rd.req_tag),
    .rd_data_valid(rd.data_valid),
    .rd_data_last (rd.data_last),
    .rd_data_tag  (rd.data_tag),
    .wr_req_valid (wr.req_valid),
    .wr_req_ready (wr.req_ready),
    .wr_req_addr  (wr.req_addr),
    .wr_req_beats (wr.req_beats),
    .wr_data_valid(wr.data_valid),
    .wr_data_ready(wr.data_ready),
    .wr_data_last (wr.data_last),
    .wr_strb      (wr.strb)
);
