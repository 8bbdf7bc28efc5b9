// =============================================================================
// dgv_ram_1rw.sv  One-port RAM wrapper
// =============================================================================

// read_data is only defined in the cycle after a read (en high, write_en low).
module dgv_ram_1rw #(
    parameter int Width = 32,
    parameter int Depth = 64,
    localparam int AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk,
    input  logic                 en,
    input  logic                 write_en,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    Width-1:0] write_data,
    output logic [    Width-1:0] read_data
);

  localparam int FlopLimit = 4096;

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------

  // Shapes of the one-port macros, with area in units of 0.01 um^2
  localparam int Shapes = 5;
  localparam int ShapeDepth[Shapes] = '{256, 64, 256, 128, 2048};
  localparam int ShapeWidth[Shapes] = '{256, 256, 32, 64, 39};
  localparam int ShapeArea[Shapes] = '{279300, 155610, 35112, 36115, 338698};

  // Runs at elaboration only, so it is left out of coverage
  // verilator coverage_off
  function automatic int best_shape();
    int best = 0;
    int best_cost = 0;
    for (int shape = 0; shape < Shapes; shape++) begin
      int banks = (Depth + ShapeDepth[shape] - 1) / ShapeDepth[shape];
      int slices = (Width + ShapeWidth[shape] - 1) / ShapeWidth[shape];
      int cost = banks * slices * ShapeArea[shape];
      if (shape == 0 || cost < best_cost) begin
        best = shape;
        best_cost = cost;
      end
    end
    return best;
  endfunction
  // verilator coverage_on

  localparam int Shape = best_shape();
  localparam int MacroDepth = ShapeDepth[Shape];
  localparam int MacroWidth = ShapeWidth[Shape];
  localparam int MacroAddrWidth = $clog2(MacroDepth);
  localparam int Banks = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int Slices = (Width + MacroWidth - 1) / MacroWidth;
  localparam int BankWidth = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int BankSlots = 2 ** BankWidth;
  localparam int FullAddrWidth = MacroAddrWidth + BankWidth;
  localparam int PaddedWidth = Slices * MacroWidth;

  if (Width * Depth <= FlopLimit) begin : g_flops

    // -------------------------------------------------------------------------
    // Flop array
    // -------------------------------------------------------------------------

    logic [Width-1:0] memory[Depth];

    always_ff @(posedge clk) begin
      if (en && write_en) begin
        memory[addr] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !write_en) begin
        read_data <= memory[addr];
      end
    end

  end else begin : g_macros

    // -------------------------------------------------------------------------
    // Macro tiles
    // -------------------------------------------------------------------------

    logic [FullAddrWidth-1:0] addr_full;
    logic [    BankWidth-1:0] bank_select;
    logic [    BankWidth-1:0] read_bank_q;
    logic [  PaddedWidth-1:0] write_data_padded;
    logic [  PaddedWidth-1:0] bank_data         [BankSlots];

    assign addr_full         = FullAddrWidth'(addr);
    assign bank_select       = addr_full[FullAddrWidth-1:MacroAddrWidth];
    assign write_data_padded = PaddedWidth'(write_data);

    always_ff @(posedge clk) begin
      if (en && !write_en) begin
        read_bank_q <= bank_select;
      end
    end

    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      logic bank_en;

      assign bank_en = en && (bank_select == BankWidth'(bank));

      for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
        logic [MacroAddrWidth-1:0] macro_addr;
        logic [    MacroWidth-1:0] wdata;
        logic [    MacroWidth-1:0] rdata;

        assign macro_addr = addr_full[MacroAddrWidth-1:0];
        assign wdata = write_data_padded[slice*MacroWidth+:MacroWidth];
        assign bank_data[bank][slice*MacroWidth+:MacroWidth] = rdata;

        case (Shape)
          0: begin : g_256x256
            fakeram7_256x256 u_macro (
                .rd_out (rdata),
                .addr_in(macro_addr),
                .we_in  (write_en),
                .wd_in  (wdata),
                .clk    (clk),
                .ce_in  (bank_en)
            );
          end
          1: begin : g_64x256
            fakeram7_64x256 u_macro (
                .rd_out (rdata),
                .addr_in(macro_addr),
                .we_in  (write_en),
                .wd_in  (wdata),
                .clk    (clk),
                .ce_in  (bank_en)
            );
          end
          2: begin : g_256x32
            fakeram7_256x32 u_macro (
                .rd_out (rdata),
                .addr_in(macro_addr),
                .we_in  (write_en),
                .wd_in  (wdata),
                .clk    (clk),
                .ce_in  (bank_en)
            );
          end
          3: begin : g_128x64
            fakeram7_128x64 u_macro (
                .rd_out (rdata),
                .addr_in(macro_addr),
                .we_in  (write_en),
                .wd_in  (wdata),
                .clk    (clk),
                .ce_in  (bank_en)
            );
          end
          default:
          begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .rd_out (rdata),
                .addr_in(macro_addr),
                .we_in  (write_en),
                .wd_in  (wdata),
                .clk    (clk),
                .ce_in  (bank_en)
            );
          end
        endcase
      end
    end

    // Unused bank slots read as zero, so the read mux is a full power of two
    for (genvar bank = Banks; bank < BankSlots; bank++) begin : g_spare_bank
      assign bank_data[bank] = '0;
    end

    assign read_data = bank_data[read_bank_q][Width-1:0];

  end

endmodule
