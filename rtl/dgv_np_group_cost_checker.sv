// =============================================================================
// dgv_np_group_cost_checker.sv
// Cost RAM writes and lane costs stay in the group
// =============================================================================

// The shadow takes only write-stream beats of the group's own rows, and the
// model pipeline reads each lane's entry from its own row's shadow, so a lane
// cost that matches the model came from the group's own RAM.
module dgv_np_group_cost_checker
  import dgv_pkg::*;
  import dgv_np_pkg::*;
#(
    parameter  int Rows          = 8,
    localparam int CostAddrWidth = $clog2(CostRamDepth)
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic     [     RowWidth-1:0]                    first_row,
    input logic     [       RowWidth:0]                    tile_rows,
    input logic                                            tile_parity,
    input logic                                            write_valid,
    input logic     [       RowWidth:0]                    write_row,
    input logic     [CostRingWidth-1:0]                    write_ring,
    input logic     [CostWordWidth-1:0]                    write_word,
    input logic                                            fetch_a,
    input logic                                            fetch_b,
    input logic     [CostAddrWidth-1:0]                    fetch_addr,
    input logic     [              1:0]                    col_half,
    input np_beat_t                                        beat_s2,
    input np_beat_t                                        beat_s3,
    input logic     [         Rows-1:0][    CostWidth-1:0] lane_cost,
    input logic     [       Rows/2-1:0]                    ram_write_en,
    input logic     [       Rows/2-1:0][CostAddrWidth-1:0] ram_write_addr
);

  localparam int Rams = Rows / 2;

  logic unused_ports;

  assign unused_ports = ^{beat_s2, beat_s3};

  // The model is testbench-style code: blocking updates inside one clocked
  // process
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */

  default clocking @(posedge clk);
  endclocking

  // A group takes its reset from a register chain, so its rst_n holds its
  // power-up value until the first clock edge
  /* verilator lint_off PROCASSINIT */
  logic settled = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  default disable iff (!rst_n || !settled);

  function automatic bit own_row(logic [RowWidth:0] row);
    return (int'(row) >= int'(first_row)) && (int'(row) < int'(first_row) + Rows);
  endfunction

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------
  for (genvar g = 0; g < Rams; g++) begin : g_write
    int   pair;
    logic pair_beat;

    assign pair      = int'(first_row) / 2 + g;
    assign pair_beat = write_valid && own_row(write_row) && (int'(write_row) / 2 == pair);

    a_write_own_row :
    assert property (ram_write_en[g] |-> pair_beat && (ram_write_addr[g] == {write_row[0], write_ring}))
    else
      $error("cost RAM of rows %0d and %0d written for row %0d", 2 * pair, 2 * pair + 1, write_row);

    a_write_taken :
    assert property (pair_beat |-> ram_write_en[g])
    else $error("cost beat of row %0d not written to its own RAM", write_row);
  end

  // ---------------------------------------------------------------------------
  // Shadow RAMs and lane model
  // ---------------------------------------------------------------------------
  logic [CostWordWidth-1:0] shadow     [Rams] [CostRamDepth];
  bit                       shadow_set [Rams] [CostRamDepth];
  logic [CostWordWidth-1:0] read_word  [Rams] [           2];
  bit                       read_set   [Rams] [           2];
  bit                       fetched    [   2];
  logic [CostHalfWidth-1:0] model_half [Rows];
  bit                       half_set   [Rows];
  logic [    CostWidth-1:0] model_early[Rams];
  bit                       early_set  [Rams];
  logic [    CostWidth-1:0] model_row  [Rows];
  bit                       row_set    [Rows];
  logic [    CostWidth-1:0] model_lane [Rows];
  bit                       lane_set   [Rows];

  initial begin
    for (int g = 0; g < Rams; g++) begin
      for (int a = 0; a < CostRamDepth; a++) begin
        shadow_set[g][a] = 0;
      end
      read_set[g]  = '{0, 0};
      early_set[g] = 0;
    end
    for (int s = 0; s < Rows; s++) begin
      half_set[s] = 0;
      row_set[s]  = 0;
      lane_set[s] = 0;
    end
    fetched = '{0, 0};
  end

  always @(posedge clk) begin
    bit enable[Rows];

    // Lane costs of this cycle against the model
    if (rst_n) begin
      for (int s = 0; s < Rows; s++) begin
        if (lane_set[s]) begin
          assert (lane_cost[s] === model_lane[s])
          else
            $error(
                "lane %0d cost %0d, its own row's RAM holds %0d",
                int'(first_row) + s,
                lane_cost[s],
                model_lane[s]
            );
        end
      end
    end

    // Register stages, last first
    for (int s = 0; s < Rows; s++) begin
      model_lane[s] = model_row[s];
      lane_set[s]   = row_set[s];
      enable[s]     = ((int'(first_row) + s) < int'(tile_rows));
    end
    for (int g = 0; g < Rams; g++) begin
      model_row[2*g]   = model_early[g];
      row_set[2*g]     = early_set[g];
      model_row[2*g+1] = model_half[2*g+1][int'(beat_s3.d[2:0])*CostWidth+:CostWidth];
      row_set[2*g+1]   = half_set[2*g+1];
      model_early[g]   = model_half[2*g][int'(beat_s2.d[2:0])*CostWidth+:CostWidth];
      early_set[g]     = half_set[2*g];
    end
    for (int g = 0; g < Rams; g++) begin
      if (fetched[0]) begin
        model_half[2*g] = read_word[g][0][int'(col_half[tile_parity])*CostHalfWidth+:CostHalfWidth];
        half_set[2*g] = read_set[g][0];
      end
      if (fetched[1]) begin
        model_half[2*g+1] = read_word[g][1][int'(col_half[!tile_parity])*CostHalfWidth+:CostHalfWidth];
        half_set[2*g+1] = read_set[g][1];
      end
    end

    // Reads see the word before this cycle's write
    for (int g = 0; g < Rams; g++) begin
      if (fetch_a) begin
        read_word[g][0] = shadow[g][fetch_addr];
        read_set[g][0]  = shadow_set[g][fetch_addr] && enable[2*g];
      end
      if (fetch_b) begin
        read_word[g][1] = shadow[g][fetch_addr];
        read_set[g][1]  = shadow_set[g][fetch_addr] && enable[2*g+1];
      end
    end
    fetched[0] = rst_n && fetch_a;
    fetched[1] = rst_n && fetch_b;

    if (write_valid && own_row(write_row)) begin
      int g;
      int a;
      g                = int'(write_row) / 2 - int'(first_row) / 2;
      a                = int'({write_row[0], write_ring});
      shadow[g][a]     = write_word;
      shadow_set[g][a] = 1;
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on BLKSEQ */

endmodule

bind dgv_np_group_cost dgv_np_group_cost_checker #(
    .Rows(Rows)
) u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .first_row     (first_row),
    .tile_rows     (tile_rows),
    .tile_parity   (tile_parity),
    .write_valid   (write_valid),
    .write_row     (write_row),
    .write_ring    (write_ring),
    .write_word    (write_word),
    .fetch_a       (fetch_a),
    .fetch_b       (fetch_b),
    .fetch_addr    (fetch_addr),
    .col_half      (col_half),
    .beat_s2       (beat_s2),
    .beat_s3       (beat_s3),
    .lane_cost     (lane_cost),
    .ram_write_en  (ram_write_en),
    .ram_write_addr(ram_write_addr)
);
