// =============================================================================
// dgv_upsample_window.sv
// Level-1 line buffers and window walk of the upsampler
// =============================================================================

// Four line buffer slots hold level-1 rows j - 1 to j + 1 while row j + 2 is
// written, for the disparities and confidences and for the guide means. Each
// full-resolution row reads the groups of its three level-1 rows again, and a
// three-column window steps one level-1 column every two output pixels.
module dgv_upsample_window
  import dgv_pkg::*;
#(
    localparam int Lanes = 4,
    localparam int Slots = 4,
    localparam int SlotWidth = 2,
    localparam int Rows = 3,
    localparam int Taps = 9,
    localparam int QuadWidth = XWidth - 2
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    // Held high while no pass runs; the setup values are stable otherwise
    input  logic                                      clear,
    input  logic [      XWidth-1:0]                   width,
    input  logic [      XWidth-1:0]                   low_width,
    input  logic [   QuadWidth-1:0]                   quads,
    input  logic [             1:0]                   last_lane,
    input  logic [      YWidth-1:0]                   height,
    input  logic [      YWidth-1:0]                   low_height,
    // Line buffer writes
    input  logic                                      map_write,
    input  logic [   SlotWidth-1:0]                   map_slot,
    input  logic [   QuadWidth-1:0]                   map_quad,
    input  logic [       Lanes-1:0][DispOutWidth-1:0] map_disp,
    input  logic [       Lanes-1:0][   ConfWidth-1:0] map_conf,
    input  logic [      YWidth-1:0]                   map_rows,
    input  logic                                      mean_write,
    input  logic [   SlotWidth-1:0]                   mean_slot,
    input  logic [   QuadWidth-1:0]                   mean_quad,
    input  logic [       Lanes-1:0][  PixelWidth-1:0] mean_value,
    input  logic [      YWidth-1:0]                   mean_rows,
    // Level-1 rows whose last read is done, so their slots may be reused
    output logic [      YWidth-1:0]                   released,
    // Guide rows
    input  logic                                      guide_valid,
    output logic                                      guide_ready,
    input  logic [AxiDataWidth-1:0]                   guide_data,
    // Pixels, one a cycle while room is high
    input  logic                                      issue_room,
    output logic                                      issue_valid,
    output logic [        Taps-1:0][DispOutWidth-1:0] tap_disp,
    output logic [        Taps-1:0][  PixelWidth-1:0] tap_mean,
    output logic [  PixelWidth-1:0]                   guide,
    output logic [             1:0]                   phase,
    output logic [   ConfWidth-1:0]                   conf,
    output logic                                      row_last,
    output logic                                      frame_last
);

  localparam int LineDepth = MaxWidth / 2 / Lanes;
  localparam int LineAddrWidth = $clog2(LineDepth);

  typedef struct packed {
    logic [Lanes-1:0][DispOutWidth-1:0] disp;
    logic [Lanes-1:0][ConfWidth-1:0]    conf;
  } map_word_t;

  typedef logic [Lanes-1:0][PixelWidth-1:0] mean_word_t;

  typedef struct packed {
    logic [Rows-1:0][DispOutWidth-1:0] disp;
    logic [Rows-1:0][PixelWidth-1:0]   mean;
    logic [ConfWidth-1:0]              conf;
  } column_t;

  typedef struct packed {
    column_t [Lanes-1:0] column;
    logic                last;
  } group_t;

  // ---------------------------------------------------------------------------
  // Line buffers
  // ---------------------------------------------------------------------------
  // A level-1 row has at most LineDepth groups
  logic unused_quads;

  assign unused_quads = ^{map_quad[QuadWidth-1:LineAddrWidth], mean_quad[QuadWidth-1:LineAddrWidth]};

  map_word_t                      map_read     [Slots];
  mean_word_t                     mean_read    [Slots];
  logic                           read_go;
  logic       [    QuadWidth-1:0] fetch_quad;

  // Write registers of each slot
  logic       [        Slots-1:0] map_write_q;
  logic       [LineAddrWidth-1:0] map_addr_q   [Slots];
  map_word_t                      map_data_q   [Slots];
  logic       [        Slots-1:0] mean_write_q;
  logic       [LineAddrWidth-1:0] mean_addr_q  [Slots];
  mean_word_t                     mean_data_q  [Slots];
  logic       [       YWidth-1:0] map_rows_q;
  logic       [       YWidth-1:0] mean_rows_q;

  // Row counts follow the write registers, so a row is complete in the RAMs
  // before the prefetch sees it
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      map_rows_q  <= '0;
      mean_rows_q <= '0;
    end else begin
      map_rows_q  <= map_rows;
      mean_rows_q <= mean_rows;
    end
  end

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    // Every slot has its own copy of the write, so no register drives the
    // pins of all four slots. A copy loads only for writes to its own slot,
    // which also keeps synthesis from merging the copies into one.
    logic map_hit;
    logic mean_hit;

    assign map_hit  = map_write && (map_slot == SlotWidth'(slot));
    assign mean_hit = mean_write && (mean_slot == SlotWidth'(slot));

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        map_write_q[slot]  <= 1'b0;
        mean_write_q[slot] <= 1'b0;
      end else begin
        map_write_q[slot]  <= map_hit;
        mean_write_q[slot] <= mean_hit;
      end
    end

    always_ff @(posedge clk) begin
      if (map_hit) begin
        map_addr_q[slot] <= LineAddrWidth'(map_quad);
        map_data_q[slot] <= {map_disp, map_conf};
      end
      if (mean_hit) begin
        mean_addr_q[slot] <= LineAddrWidth'(mean_quad);
        mean_data_q[slot] <= mean_value;
      end
    end

    dgv_ram_1r1w #(
        .Width($bits(map_word_t)),
        .Depth(LineDepth)
    ) u_map (
        .clk       (clk),
        .write_en  (map_write_q[slot]),
        .write_addr(map_addr_q[slot]),
        .write_data(map_data_q[slot]),
        .write_mask('1),
        .read_en   (read_go),
        .read_addr (LineAddrWidth'(fetch_quad)),
        .read_data (map_read[slot])
    );

    dgv_ram_1r1w #(
        .Width($bits(mean_word_t)),
        .Depth(LineDepth)
    ) u_mean (
        .clk       (clk),
        .write_en  (mean_write_q[slot]),
        .write_addr(mean_addr_q[slot]),
        .write_data(mean_data_q[slot]),
        .write_mask('1),
        .read_en   (read_go),
        .read_addr (LineAddrWidth'(fetch_quad)),
        .read_data (mean_read[slot])
    );
  end

  // ---------------------------------------------------------------------------
  // Group prefetch
  // ---------------------------------------------------------------------------
  // Centre row c needs level-1 rows up to c + 1, clamped to the map. Its slots
  // are released once the groups of its last full-resolution row are read.
  logic   [   YWidth-1:0] fetch_row;
  logic                   fetch_lower;
  logic                   fetch_last_quad;
  logic                   fetch_last_pass;
  logic   [     YWidth:0] fetch_need;
  logic                   fetch_ready;
  logic                   room;
  logic                   in_flight;
  logic   [SlotWidth-1:0] flight_slot     [Rows];
  logic                   flight_last;
  logic   [SlotWidth-1:0] row_slot        [Rows];
  logic                   group_pop;

  // Queue of prefetched groups
  group_t                 queue           [   2];
  logic                   queue_head;
  logic                   queue_tail;
  logic   [          1:0] queue_count;

  // The read enable drives the pins of every slot, so it comes from registers
  // through compares alone. The need of the next centre row is loaded as the
  // row advances, and room takes no credit for a group popped this cycle.
  function automatic logic [YWidth:0] need(input logic [YWidth:0] rows,
                                           input logic [YWidth-1:0] limit);
    return (rows > {1'b0, limit}) ? {1'b0, limit} : rows;
  endfunction

  assign fetch_ready = ({1'b0, map_rows_q} >= fetch_need) && ({1'b0, mean_rows_q} >= fetch_need);
  assign fetch_last_quad = (fetch_quad == quads - 1'b1);
  assign fetch_last_pass = fetch_lower || ({fetch_row, 1'b1} >= {1'b0, height});
  assign room = (queue_count + 2'(in_flight)) < 2'd2;
  assign read_go = (fetch_row != low_height) && fetch_ready && room;
  assign released = fetch_row;

  assign row_slot[0] = (fetch_row == '0) ? '0 : SlotWidth'(fetch_row - 1'b1);
  assign row_slot[1] = SlotWidth'(fetch_row);
  assign row_slot[2] = (fetch_row + 1'b1 == low_height) ? SlotWidth'(fetch_row)
                                                          : SlotWidth'(fetch_row + 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fetch_row   <= '0;
      fetch_lower <= 1'b0;
      fetch_quad  <= '0;
      fetch_need  <= need((YWidth + 1)'(2), low_height);
      in_flight   <= 1'b0;
    end else begin
      in_flight <= read_go;
      if (read_go) begin
        fetch_quad <= fetch_last_quad ? '0 : fetch_quad + 1'b1;
        if (fetch_last_quad) begin
          fetch_lower <= !fetch_last_pass;
          if (fetch_last_pass) begin
            fetch_row  <= fetch_row + 1'b1;
            fetch_need <= need({1'b0, fetch_row} + (YWidth + 1)'(3), low_height);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_go) begin
      flight_slot <= row_slot;
      flight_last <= fetch_last_quad;
    end
  end

  // Arriving group
  group_t arriving;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int row = 0; row < Rows; row++) begin
        arriving.column[lane].disp[row] = map_read[flight_slot[row]].disp[lane];
        arriving.column[lane].mean[row] = mean_read[flight_slot[row]][lane];
      end
      arriving.column[lane].conf = map_read[flight_slot[1]].conf[lane];
    end
    arriving.last = flight_last;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      queue_head  <= 1'b0;
      queue_tail  <= 1'b0;
      queue_count <= '0;
    end else begin
      if (in_flight) begin
        queue_tail <= !queue_tail;
      end
      if (group_pop) begin
        queue_head <= !queue_head;
      end
      queue_count <= queue_count + 2'(in_flight) - 2'(group_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (in_flight) begin
      queue[queue_tail] <= arriving;
    end
  end

  // ---------------------------------------------------------------------------
  // Column stream
  // ---------------------------------------------------------------------------
  logic    [1:0] lane;
  logic          column_valid;
  logic          column_pop;
  column_t       column;
  group_t        head;

  assign head         = queue[queue_head];
  assign column_valid = (queue_count != '0);
  assign column       = head.column[lane];
  assign group_pop    = column_pop && ((lane == 2'd3) || (head.last && (lane == last_lane)));

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      lane <= '0;
    end else if (column_pop) begin
      lane <= group_pop ? '0 : lane + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Window walk
  // ---------------------------------------------------------------------------
  // Each output row first loads columns 0 and 1 (column -1 clamps to 0). The
  // window then shifts after the last pixel of each level-1 column, and past
  // the right edge the last column is kept.
  typedef enum logic [1:0] {
    WalkLoadFirst,
    WalkLoadSecond,
    WalkPixels,
    WalkDone
  } walk_e;

  walk_e                walk;
  logic                 unused_left;
  column_t              left;
  column_t              centre;
  column_t              right;
  logic    [XWidth-1:0] x;
  logic    [YWidth-1:0] out_row;
  logic                 out_lower;
  logic                 column_end;
  logic                 need_column;
  logic                 go;
  logic    [XWidth-1:0] x_next;
  logic                 x_last;
  logic                 x_more;
  logic                 row_done;
  logic                 frame_done;

  // Only the centre column's confidence is used
  assign unused_left = ^{left.conf, right.conf};

  // The row end and whether a column is left to load are registered with x,
  // because go enables every window and issue register
  assign x_next = x_last ? '0 : x + 1'b1;
  assign column_end = x[0] || x_last;
  assign need_column = column_end && x_more;
  assign go = (walk == WalkPixels) && issue_room && guide_valid && (!need_column || column_valid);
  assign row_done = go && x_last;
  assign frame_done  = row_done && (out_row == low_height - 1'b1)
      && (out_lower || ({out_row, 1'b1} >= {1'b0, height}));
  assign guide_ready = go && ((x[3:0] == 4'hF) || x_last);

  always_comb begin
    column_pop = 1'b0;
    unique case (walk)
      WalkLoadFirst, WalkLoadSecond: column_pop = column_valid;
      WalkPixels:                    column_pop = go && need_column;
      default:                       column_pop = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      walk      <= WalkLoadFirst;
      x         <= '0;
      x_last    <= (width == XWidth'(1));
      x_more    <= (XWidth'(2) < low_width);
      out_row   <= '0;
      out_lower <= 1'b0;
    end else begin
      unique case (walk)
        WalkLoadFirst: begin
          if (column_valid) begin
            walk <= WalkLoadSecond;
          end
        end
        WalkLoadSecond: begin
          if (column_valid) begin
            walk <= WalkPixels;
          end
        end
        WalkPixels: begin
          if (go) begin
            x      <= x_next;
            x_last <= (x_next == width - 1'b1);
            x_more <= (XWidth'(x_next[XWidth-1:1]) + XWidth'(2)) < low_width;
          end
          if (row_done) begin
            if (out_lower || ({out_row, 1'b1} >= {1'b0, height})) begin
              out_row   <= out_row + 1'b1;
              out_lower <= 1'b0;
            end else begin
              out_lower <= 1'b1;
            end
            walk <= frame_done ? WalkDone : WalkLoadFirst;
          end
        end
        default: walk <= WalkDone;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    unique case (walk)
      WalkLoadFirst: begin
        left   <= column;
        centre <= column;
      end
      WalkLoadSecond: begin
        right <= column;
      end
      WalkPixels: begin
        if (go && column_end) begin
          left   <= centre;
          centre <= right;
          if (need_column) begin
            right <= column;
          end
        end
      end
      default: begin
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Issue register
  // ---------------------------------------------------------------------------
  // Tap k = 3 (dy + 1) + (dx + 1), rows top to bottom, columns left to right.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      issue_valid <= 1'b0;
    end else begin
      issue_valid <= go;
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      for (int row = 0; row < Rows; row++) begin
        tap_disp[3*row+0] <= left.disp[row];
        tap_disp[3*row+1] <= centre.disp[row];
        tap_disp[3*row+2] <= right.disp[row];
        tap_mean[3*row+0] <= left.mean[row];
        tap_mean[3*row+1] <= centre.mean[row];
        tap_mean[3*row+2] <= right.mean[row];
      end
      guide      <= guide_data[x[3:0]*PixelWidth+:PixelWidth];
      phase      <= {out_lower, x[0]};
      conf       <= centre.conf;
      row_last   <= x_last;
      frame_last <= frame_done;
    end
  end

endmodule
