// =============================================================================
// dgv_np_export.sv
// Export stream: record choice, reads and output buffer
// =============================================================================

// A record is sent whole once chosen. A read is issued only while the output
// buffer has room for it and for every read still in flight. West and east
// words return ReadLatency cycles after their grant, and north and south words
// are delayed to the same latency, so both kinds land in issue order.
module dgv_np_export
  import dgv_pkg::*;
  import dgv_np_pkg::*;
#(
    parameter int ReadLatency = 1
) (
    input logic     clk,
    input logic     rst_n,
    input np_tile_t tile,
    input logic     flushing,

    // West and east records
    input  logic [             1:0]             vert_ready,
    input  logic [             1:0][RowWidth:0] vert_rows,
    output logic                                vert_req,
    output logic                                vert_side,
    output logic [    RowWidth-1:0]             vert_row,
    output logic                                vert_done,
    input  logic                                vert_grant,
    input  logic [AxiDataWidth-1:0]             vert_data,

    // North and south records
    input  logic [             1:0]           horiz_ready,
    input  logic [             1:0][XWidth:0] horiz_next,
    input  logic [             1:0][XWidth:0] horiz_total,
    output logic                              horiz_req,
    output logic                              horiz_side,
    output logic                              horiz_next_record,
    input  logic [AxiDataWidth-1:0]           horiz_data,

    // Shared beat index of the record being read
    output logic [BndBeatWidth-1:0] beat,

    // Stream
    output logic                     exp_valid,
    input  logic                     exp_ready,
    output edge_e                    exp_side,
    output logic  [      XWidth-1:0] exp_pos,
    output logic  [BndBeatWidth-1:0] exp_beat,
    output logic  [AxiDataWidth-1:0] exp_data,
    output logic                     exp_last
);

  localparam int BufferDepth = ReadLatency + 1;
  localparam int HeldWidth = $clog2(BufferDepth + 1);

  logic unused_tile;

  assign unused_tile = ^tile;

  typedef struct packed {
    edge_e                   side;
    logic [XWidth-1:0]       pos;
    logic [BndBeatWidth-1:0] beat;
    logic                    last;
  } tag_t;

  // ---------------------------------------------------------------------------
  // Record choice
  // ---------------------------------------------------------------------------
  logic                          active;
  logic                          vertical;
  logic                          side;
  logic [XWidth-1:0]             pos;
  logic                          side_last;
  logic [       1:0][RowWidth:0] row;
  logic                          issue;
  logic                          record_end;
  logic                          pick_vertical;
  logic                          pick_side;
  logic                          pick;

  always_comb begin
    pick          = 1'b0;
    pick_vertical = 1'b0;
    pick_side     = 1'b0;
    for (int s = 1; s >= 0; s--) begin
      if (vert_ready[s] && (row[s] < vert_rows[s])) begin
        pick          = 1'b1;
        pick_vertical = 1'b1;
        pick_side     = 1'(s);
      end
    end
    for (int s = 1; s >= 0; s--) begin
      if (horiz_ready[s]) begin
        pick          = 1'b1;
        pick_vertical = 1'b0;
        pick_side     = 1'(s);
      end
    end
  end

  assign record_end = issue && (beat == tile.record_beats - 1);

  always_ff @(posedge clk) begin
    if (!rst_n || flushing) begin
      active <= 1'b0;
      row    <= '0;
    end else begin
      if (!active && pick) begin
        active   <= 1'b1;
        vertical <= pick_vertical;
        side     <= pick_side;
        beat     <= '0;
        if (pick_vertical) begin
          pos       <= XWidth'(row[pick_side]);
          side_last <= (row[pick_side] + 1 == vert_rows[pick_side]);
        end else begin
          pos       <= XWidth'(horiz_next[pick_side]);
          side_last <= (horiz_next[pick_side] + 1 == horiz_total[pick_side]);
        end
      end else if (issue) begin
        beat <= beat + 1;
        if (record_end) begin
          active <= 1'b0;
          if (vertical) begin
            row[side] <= side_last ? '0 : row[side] + 1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  logic [HeldWidth-1:0] held;
  logic [HeldWidth-1:0] flight_count;
  logic                 in_flight;
  logic                 room;

  assign room              = (held + flight_count) < HeldWidth'(BufferDepth);
  assign vert_req          = active && vertical && room;
  assign vert_side         = side;
  assign vert_row          = RowWidth'(pos);
  assign horiz_req         = active && !vertical && room;
  assign horiz_side        = side;
  assign issue             = vertical ? vert_req && vert_grant : horiz_req;
  assign vert_done         = record_end && vertical && side_last;
  assign horiz_next_record = record_end && !vertical;

  tag_t tag_issue;
  tag_t tag_flight;
  logic data_vertical;

  always_comb begin
    tag_issue.side = vertical ? (side ? EdgeEast : EdgeWest) : (side ? EdgeSouth : EdgeNorth);
    tag_issue.pos  = pos;
    tag_issue.beat = beat;
    tag_issue.last = side_last && (beat == tile.record_beats - 1);
  end

  // Reads in flight
  logic [ReadLatency:1] flight_line;
  tag_t                 tag_line      [1:ReadLatency];
  logic [ReadLatency:1] vertical_line;

  always_ff @(posedge clk) begin
    if (!rst_n || flushing) begin
      flight_line <= '0;
    end else begin
      flight_line <= ReadLatency'({flight_line, issue});
    end
  end

  always_ff @(posedge clk) begin
    tag_line[1]   <= tag_issue;
    vertical_line <= ReadLatency'({vertical_line, vertical});
    for (int k = 2; k <= ReadLatency; k++) begin
      tag_line[k] <= tag_line[k-1];
    end
  end

  always_comb begin
    flight_count = '0;
    for (int k = 1; k <= ReadLatency; k++) begin
      flight_count += HeldWidth'(flight_line[k]);
    end
  end

  assign in_flight     = flight_line[ReadLatency];
  assign tag_flight    = tag_line[ReadLatency];
  assign data_vertical = vertical_line[ReadLatency];

  // North and south words
  logic [AxiDataWidth-1:0] horiz_word;

  if (ReadLatency > 1) begin : g_horiz_delay
    logic [AxiDataWidth-1:0] horiz_line[1:ReadLatency-1];

    always_ff @(posedge clk) begin
      horiz_line[1] <= horiz_data;
      for (int k = 2; k < ReadLatency; k++) begin
        horiz_line[k] <= horiz_line[k-1];
      end
    end

    assign horiz_word = horiz_line[ReadLatency-1];
  end else begin : g_horiz_direct
    assign horiz_word = horiz_data;
  end

  // ---------------------------------------------------------------------------
  // Output buffer
  // ---------------------------------------------------------------------------
  logic [BufferDepth-1:0][AxiDataWidth-1:0] buffer_data;
  tag_t [BufferDepth-1:0]                   buffer_tag;
  logic                                     pop;

  assign pop = exp_valid && exp_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flushing) begin
      held <= '0;
    end else begin
      held <= held + HeldWidth'(in_flight) - HeldWidth'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      for (int k = 0; k < BufferDepth - 1; k++) begin
        buffer_data[k] <= buffer_data[k+1];
        buffer_tag[k]  <= buffer_tag[k+1];
      end
    end
    if (in_flight) begin
      buffer_data[held-HeldWidth'(pop)] <= data_vertical ? vert_data : horiz_word;
      buffer_tag[held-HeldWidth'(pop)]  <= tag_flight;
    end
  end

  assign exp_valid = (held != '0);
  assign exp_side  = buffer_tag[0].side;
  assign exp_pos   = buffer_tag[0].pos;
  assign exp_beat  = buffer_tag[0].beat;
  assign exp_data  = buffer_data[0];
  assign exp_last  = buffer_tag[0].last;

endmodule
