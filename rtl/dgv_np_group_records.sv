// =============================================================================
// dgv_np_group_records.sv
// West and east record RAMs of one lane group
// =============================================================================

module dgv_np_group_records
  import dgv_pkg::*;
  import dgv_np_pkg::*;
#(
    parameter int Rows = 8
) (
    input logic clk,
    input logic rst_n,

    // First row of the group, even
    input logic [RowWidth-1:0] first_row,

    // Import stream
    input logic                       import_write,
    input logic                       import_norm,
    input logic                       import_side,
    input logic [       RowWidth-1:0] import_row,
    input logic [RecordLaneWidth-1:0] import_lane,
    input logic [   AxiDataWidth-1:0] import_data,

    // Export beat writes
    input logic                       write_west,
    input logic                       write_east,
    input logic [RecordAddrWidth-1:0] write_addr,

    // Export capture from the lanes
    input logic                                                    capture_beat,
    input logic [RecordLaneWidth-1:0]                              capture_lane,
    input logic [                1:0]                              capture_row_bit,
    input logic [           Rows-1:0][NumEdges-1:0][ MsgWidth-1:0] out_msg,
    input logic [                1:0]                              norm_sends,
    input logic [                1:0]                              norm_row_bit,
    input logic                                                    norm_valid,
    input logic [           Rows-1:0][NumEdges-1:0][NormWidth-1:0] out_norm,

    // Sweep reads, stage 2 to stage 4
    input  logic                                                        read_next,
    input  logic     [RecordAddrWidth-1:0]                              read_addr_next,
    input  np_beat_t                                                    beat_s2,
    output logic     [         Rows/2-1:0][MsgWidth-1:0]                pair_value,
    output logic     [                1:0][    Rows-1:0][NormWidth-1:0] side_norm,

    // Export drain
    input  logic                    drain_grant,
    input  logic                    drain_side,
    input  logic [    RowWidth-1:0] drain_row,
    input  logic [BndBeatWidth-1:0] drain_beat,
    output logic [AxiDataWidth-1:0] drain_word,
    output logic [   NormWidth-1:0] drain_norm
);

  localparam int Pairs = Rows / 2;
  localparam int LaneWidth = RecordLaneWidth;
  localparam int PairIndexWidth = (Pairs > 1) ? $clog2(Pairs) : 1;

  typedef logic [RecordValues-1:0][MsgWidth-1:0] beat_t;

  if (Rows % 2 != 0) begin : g_bad_rows
    $error("dgv_np_group_records: Rows %0d must be even", Rows);
  end

  logic unused_inputs;

  assign unused_inputs = ^{beat_s2, drain_beat};

  // Row of the group and row pair of the group
  logic [RowWidth-1:0] import_offset;
  logic [RowWidth-1:0] drain_offset;

  assign import_offset = import_row - first_row;
  assign drain_offset  = drain_row - first_row;

  function automatic logic own_row(input logic [RowWidth-1:0] offset);
    return int'(offset) < Rows;
  endfunction

  // ---------------------------------------------------------------------------
  // Import norms
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (import_norm && own_row(import_offset)) begin
      side_norm[import_side][int'(import_offset)] <= import_data[import_lane*MsgWidth+:MsgWidth];
    end
  end

  // ---------------------------------------------------------------------------
  // Export capture
  // ---------------------------------------------------------------------------
  logic  [          1:0]                           row_bit_q;
  logic  [LaneWidth-1:0]                           lane_q;
  logic                                            beat_q;
  logic  [          1:0][Pairs-1:0][ MsgWidth-1:0] value_q;
  beat_t [          1:0][Pairs-1:0]                gather;
  beat_t [    Pairs-1:0]                           west_word;
  logic  [          1:0][ Rows-1:0][NormWidth-1:0] export_norm;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q <= 1'b0;
    end else begin
      beat_q <= capture_beat;
    end
  end

  always_ff @(posedge clk) begin
    row_bit_q <= capture_row_bit;
    lane_q    <= capture_lane;
    for (int m = 0; m < Pairs; m++) begin
      value_q[SideWest][m] <= out_msg[2*m+int'(row_bit_q[SideWest])][EdgeWest];
      value_q[SideEast][m] <= out_msg[2*m+int'(row_bit_q[SideEast])][EdgeEast];
    end
  end

  always_comb begin
    for (int m = 0; m < Pairs; m++) begin
      west_word[m] = gather[SideWest][m];
      west_word[m][lane_q] = value_q[SideWest][m];
    end
  end

  always_ff @(posedge clk) begin
    if (beat_q) begin
      for (int s = 0; s < 2; s++) begin
        for (int m = 0; m < Pairs; m++) begin
          gather[s][m][lane_q] <= value_q[s][m];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (norm_valid) begin
      for (int s = 0; s < 2; s++) begin
        if (norm_sends[s]) begin
          for (int m = 0; m < Pairs; m++) begin
            export_norm[s][2*m+int'(norm_row_bit[s])] <=
                out_norm[2*m+int'(norm_row_bit[s])][(s == SideWest) ? EdgeWest : EdgeEast];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Row-pair RAMs
  // ---------------------------------------------------------------------------
  // The write controls, the import data and the sweep's read address are
  // registered here, once per group, because one net to every macro of the
  // store misses the clock. The keep attribute stops synthesis from merging
  // the copies of different groups.
  logic                       group_west;
  logic                       group_east;
  logic [RecordAddrWidth-1:0] group_write_addr;
  logic [   AxiDataWidth-1:0] group_import;
  logic                       group_read_en;
  logic [RecordAddrWidth-1:0] group_read_addr;
  logic [          Pairs-1:0] pair_write_en;
  logic [      LaneWidth-1:0] lane_s3;
  logic [      LaneWidth-1:0] lane_s4;

  (* keep *)
  always_ff @(posedge clk) begin
    group_west       <= write_west;
    group_east       <= write_east;
    group_write_addr <= write_addr;
    group_import     <= import_data;
    group_read_addr  <= read_addr_next;
  end

  (* keep *)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_read_en <= 1'b0;
    end else begin
      group_read_en <= read_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_write_en <= '0;
    end else begin
      for (int m = 0; m < Pairs; m++) begin
        pair_write_en[m] <= write_west || write_east
            || (import_write && (int'(import_offset) / 2 == m));
      end
    end
  end

  always_ff @(posedge clk) begin
    lane_s3 <= beat_s2.d[LaneWidth-1:0];
    lane_s4 <= lane_s3;
  end

  logic [          Pairs-1:0][AxiDataWidth-1:0] read_data;
  logic [RecordAddrWidth-1:0]                   drain_addr;

  assign drain_addr = {1'b1, drain_side, drain_row[0], drain_beat[ValueBeatWidth-1:0]};

  for (genvar m = 0; m < Pairs; m++) begin : g_pair
    logic                       ram_read_en;
    logic [RecordAddrWidth-1:0] ram_read_addr;
    logic [   AxiDataWidth-1:0] write_data;

    assign write_data = group_west ? west_word[m] : group_east ? gather[SideEast][m] : group_import;
    assign ram_read_en = group_read_en || (drain_grant && (int'(drain_offset) / 2 == m));
    assign ram_read_addr = group_read_en ? group_read_addr : drain_addr;

    dgv_ram_1r1w #(
        .Width(AxiDataWidth),
        .Depth(2 ** RecordAddrWidth)
    ) u_ram (
        .clk       (clk),
        .write_en  (pair_write_en[m]),
        .write_addr(group_write_addr),
        .write_data(write_data),
        .write_mask('1),
        .read_en   (ram_read_en),
        .read_addr (ram_read_addr),
        .read_data (read_data[m])
    );

    assign pair_value[m] = read_data[m][lane_s4*MsgWidth+:MsgWidth];
  end

  // ---------------------------------------------------------------------------
  // Drain word of a row in this group, zero otherwise
  // ---------------------------------------------------------------------------
  logic                      drain_own;
  logic [PairIndexWidth-1:0] drain_pair;

  always_ff @(posedge clk) begin
    if (drain_grant) begin
      drain_own  <= own_row(drain_offset);
      drain_pair <= PairIndexWidth'(int'(drain_offset) / 2);
      drain_norm <= '0;
      for (int r = 0; r < Rows; r++) begin
        if (int'(drain_offset) == r) begin
          drain_norm <= export_norm[drain_side][r];
        end
      end
    end
  end

  assign drain_word = drain_own ? read_data[drain_pair] : '0;

endmodule
