// =============================================================================
// dgv_select_checker.sv  Assertions on disparity selection
// =============================================================================

module dgv_select_checker
  import dgv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Tile command and completion
    input logic cmd_ready,
    input logic done,

    // Node queue
    input logic              snapshot,
    input logic              snapshot_final,
    input logic              slots_full,
    input logic              node_take,
    input logic [XWidth-1:0] node_x,
    input logic [YWidth-1:0] node_y,
    input logic [XWidth-1:0] core_x0,
    input logic [XWidth-1:0] core_x1,
    input logic [YWidth-1:0] core_y0,
    input logic [YWidth-1:0] core_y1,

    // Write port
    input logic                     req_valid,
    input logic                     req_ready,
    input addr_t                    req_addr,
    input logic  [             4:0] req_beats,
    input logic                     data_valid,
    input logic                     data_ready,
    input logic  [AxiDataWidth-1:0] data,
    input logic  [AxiStrbWidth-1:0] strb,
    input logic                     data_last
);

  localparam int PageBits = 12;
  localparam int BeatBits = 4;

  default clocking @(posedge clk);
  endclocking

  // Attempts start once every sampled value is from out of reset
  logic settled;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  default disable iff (!rst_n || !settled || flush);

  // ---------------------------------------------------------------------------
  // Beliefs are never held back, so the queue must always have a free slot
  // ---------------------------------------------------------------------------
  a_queue_room :
  assert property (snapshot && snapshot_final |-> !slots_full)
  else $error("node queue full: a zigzag's final nodes were dropped");

  a_node_in_core :
  assert property (node_take |-> node_x >= core_x0 && node_x <= core_x1
                                 && node_y >= core_y0 && node_y <= core_y1)
  else $error("final node (%0d, %0d) outside the tile core", node_x, node_y);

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
  // Write port
  // ---------------------------------------------------------------------------
  a_request_held :
  assert property (req_valid && !req_ready |=> req_valid && $stable(req_addr) && $stable(req_beats))
  else $error("write request withdrawn or changed before it was taken");

  a_request_shape :
  assert property (req_valid |-> req_beats >= 5'd1 && req_beats <= 5'(MaxBurstBeats)
                                 && req_addr[BeatBits-1:0] == '0)
  else $error("write request of %0d beats at %h", req_beats, req_addr);

  a_request_page :
  assert property (req_valid |-> (req_addr[PageBits-1:BeatBits] + (PageBits - BeatBits)'(req_beats - 1'b1))
                                 >= req_addr[PageBits-1:BeatBits])
  else $error("write request at %h crosses a 4 KB boundary", req_addr);

  a_data_held :
  assert property (data_valid && !data_ready |=> data_valid && $stable(
      data
  ) && $stable(
      strb
  ) && $stable(
      data_last
  ))
  else $error("write beat withdrawn or changed before it was taken");

  a_data_enabled :
  assert property (data_valid |-> strb != '0)
  else $error("write beat without enabled bytes");

endmodule

bind dgv_select dgv_select_checker u_select_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (tile.flush),
    .cmd_ready     (tile.cmd_ready),
    .done          (tile.done),
    .snapshot      (u_track.snapshot_q),
    .snapshot_final(u_track.zigzag_final_q != '0),
    .slots_full    (u_track.slots_full),
    .node_take     (node_take),
    .node_x        (node_x),
    .node_y        (node_y),
    .core_x0       (cmd_q.core_x0),
    .core_x1       (cmd_q.core_x1),
    .core_y0       (cmd_q.core_y0),
    .core_y1       (cmd_q.core_y1),
    .req_valid     (map_wr.req_valid),
    .req_ready     (map_wr.req_ready),
    .req_addr      (map_wr.req_addr),
    .req_beats     (map_wr.req_beats),
    .data_valid    (map_wr.data_valid),
    .data_ready    (map_wr.data_ready),
    .data          (map_wr.data),
    .strb          (map_wr.strb),
    .data_last     (map_wr.data_last)
);
