// =============================================================================
// dgv_boundary_fetch.sv
// Import record reads of one border kind
// =============================================================================

// The records of a side lie back to back in memory. Without Interleave the
// sides follow one another, each read as one run. With Interleave and both
// sides imported the records alternate between the sides, one record a run.
// Every burst reserves its beats in a ring before it is requested, and its
// beats are written where it reserved them, so the ring drains in stream
// order even when bursts return out of order.
module dgv_boundary_fetch
  import dgv_pkg::*;
#(
    parameter bit Interleave = 1'b0,
    parameter int TagWidth   = 4,
    parameter int Depth      = 128
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Tile
    input  logic               start,
    input  logic  [       1:0] side_enable,
    input  addr_t [       1:0] side_addr,
    input  logic  [XWidth-1:0] records,
    input  logic  [       4:0] record_beats,
    output logic               busy,
    output logic               finished,

    // Read port
    output logic                     req_valid,
    input  logic                     req_ready,
    output addr_t                    req_addr,
    output logic  [             4:0] req_beats,
    output logic  [    TagWidth-1:0] req_tag,
    input  logic                     data_valid,
    input  logic  [AxiDataWidth-1:0] data,
    input  logic                     data_last,
    input  logic  [    TagWidth-1:0] data_tag,

    // Record stream
    output logic                    out_valid,
    input  logic                    out_ready,
    output logic                    out_side,
    output logic [      XWidth-1:0] out_pos,
    output logic [             4:0] out_beat,
    output logic [AxiDataWidth-1:0] out_data
);

  localparam int Entries = 1 << TagWidth;
  localparam int SlotWidth = $clog2(Depth);
  localparam int BeatAddr = AddrWidth - 4;
  localparam int PageBeats = 256;
  localparam int RunWidth = 17;
  localparam int OutDepth = 4;
  localparam int OutLimit = OutDepth - 1;
  localparam int RecordCountWidth = XWidth + 2;

  // ---------------------------------------------------------------------------
  // Tile
  // ---------------------------------------------------------------------------
  logic                        alternate;
  logic                        alternate_q;
  logic [          XWidth-1:0] records_q;
  logic [                 4:0] record_beats_q;
  logic [RecordCountWidth-1:0] record_total;

  assign alternate = Interleave && (side_enable == 2'b11);
  assign record_total = (side_enable == 2'b11) ? {1'b0, records, 1'b0}
                      : (side_enable != 2'b00) ? RecordCountWidth'(records) : '0;

  always_ff @(posedge clk) begin
    if (start) begin
      alternate_q    <= alternate;
      records_q      <= records;
      record_beats_q <= record_beats;
    end
  end

  // ---------------------------------------------------------------------------
  // Burst generation
  // ---------------------------------------------------------------------------
  logic                                       gen_active_q;
  logic                                       gen_side_q;
  logic [                 1:0][ BeatAddr-1:0] pointer_q;
  logic [        RunWidth-1:0]                run_beats_q;
  logic [        RunWidth-1:0]                run_left_q;
  logic [RecordCountWidth-1:0]                runs_left_q;
  logic [         SlotWidth:0]                alloc_q;
  logic [         SlotWidth:0]                read_q;
  logic [         SlotWidth:0]                used;
  logic [                 4:0]                burst;
  logic [                 8:0]                page_left;
  logic                                       issue;
  logic [        TagWidth-1:0]                tail_q;
  logic [         Entries-1:0]                entry_busy;
  logic [         Entries-1:0][SlotWidth-1:0] entry_slot;
  logic [         Entries-1:0][          3:0] entry_count;

  assign used      = alloc_q - read_q;
  assign page_left = 9'(PageBeats) - 9'(pointer_q[gen_side_q][7:0]);

  always_comb begin
    burst = 5'(MaxBurstBeats);
    if (run_left_q < RunWidth'(burst)) burst = 5'(run_left_q);
    if (page_left < 9'(burst)) burst = 5'(page_left);
  end

  // The burst length is registered, so it is worked out again in the cycle
  // after each issue
  logic [4:0] burst_q;
  logic       burst_ready_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start || issue) begin
      burst_ready_q <= 1'b0;
    end else begin
      burst_ready_q <= gen_active_q;
    end
  end

  always_ff @(posedge clk) begin
    burst_q <= burst;
  end

  assign issue = gen_active_q && burst_ready_q && (!req_valid || req_ready)
              && !entry_busy[tail_q]
              && ((SlotWidth + 1)'(Depth) - used >= (SlotWidth + 1)'(burst_q));

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      gen_active_q <= 1'b0;
      req_valid    <= 1'b0;
      alloc_q      <= '0;
      tail_q       <= '0;
    end else begin
      if (start) begin
        gen_active_q <= side_enable != 2'b00;
        runs_left_q  <= alternate ? record_total : RecordCountWidth'(side_enable[0] + side_enable[1]);
        run_beats_q <= alternate ? RunWidth'(record_beats) : RunWidth'(records * record_beats);
        run_left_q <= alternate ? RunWidth'(record_beats) : RunWidth'(records * record_beats);
        gen_side_q <= !side_enable[0];
        pointer_q[0] <= side_addr[0][AddrWidth-1:4];
        pointer_q[1] <= side_addr[1][AddrWidth-1:4];
      end else if (issue) begin
        pointer_q[gen_side_q] <= pointer_q[gen_side_q] + BeatAddr'(burst_q);
        if (run_left_q == RunWidth'(burst_q)) begin
          runs_left_q <= runs_left_q - 1'b1;
          run_left_q  <= run_beats_q;
          gen_side_q  <= alternate_q ? !gen_side_q : 1'b1;
          if (runs_left_q == RecordCountWidth'(1)) gen_active_q <= 1'b0;
        end else begin
          run_left_q <= run_left_q - RunWidth'(burst_q);
        end
      end
      if (issue) begin
        req_valid <= 1'b1;
        alloc_q   <= alloc_q + (SlotWidth + 1)'(burst_q);
        tail_q    <= tail_q + 1'b1;
      end else if (req_ready) begin
        req_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      req_addr  <= {pointer_q[gen_side_q], 4'b0};
      req_beats <= burst_q;
      req_tag   <= tail_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Returning beats
  // ---------------------------------------------------------------------------
  logic                    beat_valid_q;
  logic [    TagWidth-1:0] beat_tag_q;
  logic                    beat_last_q;
  logic [AxiDataWidth-1:0] beat_data_q;
  logic [   SlotWidth-1:0] write_slot;
  logic [       Depth-1:0] slot_valid;
  logic                    read_en;
  logic                    read_pending_q;
  logic [             1:0] held_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= data_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid) begin
      beat_tag_q  <= data_tag;
      beat_last_q <= data_last;
      beat_data_q <= data;
    end
  end

  assign write_slot = entry_slot[beat_tag_q] + SlotWidth'(entry_count[beat_tag_q]);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      entry_busy <= '0;
    end else begin
      if (beat_valid_q && beat_last_q) entry_busy[beat_tag_q] <= 1'b0;
      if (issue) entry_busy[tail_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      entry_slot[tail_q]  <= alloc_q[SlotWidth-1:0];
      entry_count[tail_q] <= '0;
    end
    if (beat_valid_q) entry_count[beat_tag_q] <= entry_count[beat_tag_q] + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      slot_valid <= '0;
    end else begin
      if (beat_valid_q) slot_valid[write_slot] <= 1'b1;
      if (read_en) slot_valid[read_q[SlotWidth-1:0]] <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Ring and stream
  // ---------------------------------------------------------------------------
  logic [AxiDataWidth-1:0] ring_data;
  logic                    out_pop;
  logic                    out_empty;
  logic                    unused_out_full;

  // Reads in flight count against the output FIFO, so it never overflows
  assign read_en = slot_valid[read_q[SlotWidth-1:0]] && (held_q < 2'(OutLimit));
  assign out_pop = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      read_q         <= '0;
      read_pending_q <= 1'b0;
      held_q         <= '0;
    end else begin
      read_pending_q <= read_en;
      if (read_en) read_q <= read_q + 1'b1;
      held_q <= held_q + 2'(read_en) - 2'(out_pop);
    end
  end

  dgv_ram_1r1w #(
      .Width(AxiDataWidth),
      .Depth(Depth)
  ) u_ring (
      .clk       (clk),
      .write_en  (beat_valid_q),
      .write_addr(write_slot),
      .write_data(beat_data_q),
      .write_mask('1),
      .read_en   (read_en),
      .read_addr (read_q[SlotWidth-1:0]),
      .read_data (ring_data)
  );

  dgv_fifo #(
      .Width(AxiDataWidth),
      .Depth(OutDepth)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .push     (read_pending_q),
      .push_data(ring_data),
      .pop      (out_pop),
      .pop_data (out_data),
      .empty    (out_empty),
      .full     (unused_out_full)
  );

  // ---------------------------------------------------------------------------
  // Record labels
  // ---------------------------------------------------------------------------
  logic [RecordCountWidth-1:0] records_left_q;
  logic                        record_end;

  assign out_valid  = !out_empty;
  assign record_end = out_beat == record_beats_q - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      busy     <= 1'b0;
      finished <= 1'b0;
    end else begin
      finished <= 1'b0;
      if (start) begin
        busy     <= side_enable != 2'b00;
        finished <= side_enable == 2'b00;
      end else if (out_pop && record_end && records_left_q == RecordCountWidth'(1)) begin
        busy     <= 1'b0;
        finished <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      out_side       <= !side_enable[0];
      out_pos        <= '0;
      out_beat       <= '0;
      records_left_q <= record_total;
    end else if (out_pop) begin
      out_beat <= out_beat + 1'b1;
      if (record_end) begin
        out_beat       <= '0;
        records_left_q <= records_left_q - 1'b1;
        if (alternate_q) begin
          out_side <= !out_side;
          if (out_side) out_pos <= out_pos + 1'b1;
        end else if (out_pos == records_q - 1'b1) begin
          out_side <= 1'b1;
          out_pos  <= '0;
        end else begin
          out_pos <= out_pos + 1'b1;
        end
      end
    end
  end

endmodule
