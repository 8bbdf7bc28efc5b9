// =============================================================================
// dgv_np_group_cost.sv
// Cost RAMs and lane cost reads of one lane group
// =============================================================================

module dgv_np_group_cost
  import dgv_pkg::*;
  import dgv_np_pkg::*;
#(
    parameter  int Rows          = 8,
    localparam int CostAddrWidth = $clog2(CostRamDepth)
) (
    input logic clk,
    input logic rst_n,

    // First row of the group, even
    input logic [RowWidth-1:0] first_row,

    // Tile constants
    input logic [RowWidth:0] tile_rows,
    input logic              tile_parity,

    // Write stream
    input logic                     write_valid,
    input logic [       RowWidth:0] write_row,
    input logic [CostRingWidth-1:0] write_ring,
    input logic [CostWordWidth-1:0] write_word,

    // Reads
    input  logic                                        fetch_a,
    input  logic                                        fetch_b,
    input  logic     [CostAddrWidth-1:0]                fetch_addr,
    input  logic     [              1:0]                col_half,
    input  np_beat_t                                    beat_s2,
    input  np_beat_t                                    beat_s3,
    output logic     [         Rows-1:0][CostWidth-1:0] lane_cost
);

  // RAM write ports
  logic [Rows/2-1:0]                    ram_write_en;
  logic [Rows/2-1:0][CostAddrWidth-1:0] ram_write_addr;

  localparam int Rams = Rows / 2;

  if (Rows % 2 != 0) begin : g_bad_rows
    $error("dgv_np_group_cost: Rows %0d must be even", Rows);
  end

  logic unused_beats;

  assign unused_beats = ^{beat_s2, beat_s3};

  // ---------------------------------------------------------------------------
  // Fetch enables
  // ---------------------------------------------------------------------------
  logic            fetched_a;
  logic            fetched_b;
  logic [Rows-1:0] row_enable;

  always_comb begin
    for (int s = 0; s < Rows; s++) begin
      row_enable[s] = ((RowWidth + 1)'(first_row) + (RowWidth + 1)'(s) < tile_rows);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetched_a <= 1'b0;
      fetched_b <= 1'b0;
    end else begin
      fetched_a <= fetch_a;
      fetched_b <= fetch_b;
    end
  end

  // ---------------------------------------------------------------------------
  // Row-pair RAMs
  // ---------------------------------------------------------------------------
  logic [Rows-1:0][CostHalfWidth-1:0] current;
  logic [Rows-1:0][    CostWidth-1:0] row_cost;
  logic [Rams-1:0][    CostWidth-1:0] early_cost;

  for (genvar g = 0; g < Rams; g++) begin : g_ram
    logic                     read_en;
    logic [CostWordWidth-1:0] read_data;

    assign read_en = (fetch_a && row_enable[2*g]) || (fetch_b && row_enable[2*g+1]);
    assign ram_write_en[g] = write_valid
        && (write_row[RowWidth:1] == RowWidth'(first_row[RowWidth-1:1]) + RowWidth'(g));
    assign ram_write_addr[g] = {write_row[0], write_ring};

    dgv_ram_1r1w #(
        .Width(CostWordWidth),
        .Depth(CostRamDepth)
    ) u_ram (
        .clk       (clk),
        .write_en  (ram_write_en[g]),
        .write_addr(ram_write_addr[g]),
        .write_data(write_word),
        .write_mask('1),
        .read_en   (read_en),
        .read_addr (fetch_addr),
        .read_data (read_data)
    );

    // Column half of the node's column, then one entry per beat. The even row
    // picks its entry a stage early because its word arrives a cycle early.
    always_ff @(posedge clk) begin
      if (fetched_a) begin
        current[2*g] <= read_data[col_half[tile_parity]*CostHalfWidth+:CostHalfWidth];
      end
      if (fetched_b) begin
        current[2*g+1] <= read_data[col_half[!tile_parity]*CostHalfWidth+:CostHalfWidth];
      end
    end

    always_ff @(posedge clk) begin
      early_cost[g]   <= current[2*g][beat_s2.d[2:0]*CostWidth+:CostWidth];
      row_cost[2*g]   <= early_cost[g];
      row_cost[2*g+1] <= current[2*g+1][beat_s3.d[2:0]*CostWidth+:CostWidth];
    end
  end

  // ---------------------------------------------------------------------------
  // Lane costs
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    lane_cost <= row_cost;
  end

endmodule
