// =============================================================================
// dgv_ram_1r1w.sv  One-read one-write RAM wrapper
// =============================================================================

// A read in the same cycle as a write to the same address returns the old
// word. Callers that need the new word must forward it themselves.
// read_data is only defined in the cycle after read_en. Each write_mask bit
// enables one field of Width / MaskWidth bits, so Width must be a multiple of
// MaskWidth.
module dgv_ram_1r1w #(
    parameter int Width = 32,
    parameter int Depth = 64,
    parameter int MaskWidth = 1,
    localparam int AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk,
    input  logic                 write_en,
    input  logic [AddrWidth-1:0] write_addr,
    input  logic [    Width-1:0] write_data,
    input  logic [MaskWidth-1:0] write_mask,
    input  logic                 read_en,
    input  logic [AddrWidth-1:0] read_addr,
    output logic [    Width-1:0] read_data
);

  localparam int FlopLimit = 4096;
  localparam int FieldWidth = Width / MaskWidth;

  if (FieldWidth * MaskWidth != Width) begin : g_bad_mask
    $error("dgv_ram_1r1w: Width %0d is not a multiple of MaskWidth %0d", Width, MaskWidth);
  end

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------

  // Shapes of the register-file macros, with area in units of 0.01 um^2
  localparam int Shapes = 3;
  localparam int ShapeDepth[Shapes] = '{128, 64, 32};
  localparam int ShapeWidth[Shapes] = '{64, 64, 46};
  localparam int ShapeArea[Shapes] = '{28090, 23408, 10214};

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
      if (write_en) begin
        for (int field = 0; field < MaskWidth; field++) begin
          if (write_mask[field]) begin
            memory[write_addr][field*FieldWidth+:FieldWidth] <=
                write_data[field*FieldWidth+:FieldWidth];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (read_en) begin
        read_data <= memory[read_addr];
      end
    end

  end else begin : g_macros

    // -------------------------------------------------------------------------
    // Macro tiles
    // -------------------------------------------------------------------------

    logic [FullAddrWidth-1:0] write_addr_full;
    logic [FullAddrWidth-1:0] read_addr_full;
    logic [    BankWidth-1:0] write_bank;
    logic [    BankWidth-1:0] read_bank;
    logic [    BankWidth-1:0] read_bank_q;
    logic [  PaddedWidth-1:0] write_data_padded;
    logic [        Width-1:0] write_bits;
    logic [  PaddedWidth-1:0] write_bits_padded;
    logic [  PaddedWidth-1:0] bank_data         [BankSlots];

    assign write_addr_full   = FullAddrWidth'(write_addr);
    assign read_addr_full    = FullAddrWidth'(read_addr);
    assign write_bank        = write_addr_full[FullAddrWidth-1:MacroAddrWidth];
    assign read_bank         = read_addr_full[FullAddrWidth-1:MacroAddrWidth];
    assign write_data_padded = PaddedWidth'(write_data);
    assign write_bits_padded = PaddedWidth'(write_bits);

    always_comb begin
      for (int i = 0; i < Width; i++) begin
        write_bits[i] = write_mask[i/FieldWidth];
      end
    end

    always_ff @(posedge clk) begin
      if (read_en) begin
        read_bank_q <= read_bank;
      end
    end

    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      logic bank_write_en;
      logic bank_read_en;

      assign bank_write_en = write_en && (write_bank == BankWidth'(bank));
      assign bank_read_en  = read_en && (read_bank == BankWidth'(bank));

      for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
        logic [MacroAddrWidth-1:0] waddr;
        logic [MacroAddrWidth-1:0] raddr;
        logic [    MacroWidth-1:0] wdata;
        logic [    MacroWidth-1:0] wmask;
        logic [    MacroWidth-1:0] rdata;

        assign waddr = write_addr_full[MacroAddrWidth-1:0];
        assign raddr = read_addr_full[MacroAddrWidth-1:0];
        assign wdata = write_data_padded[slice*MacroWidth+:MacroWidth];
        assign wmask = write_bits_padded[slice*MacroWidth+:MacroWidth];
        assign bank_data[bank][slice*MacroWidth+:MacroWidth] = rdata;

        case (Shape)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rdata_out(rdata),
                .raddr_in (raddr),
                .ren_in   (bank_read_en),
                .wdata_in (wdata),
                .waddr_in (waddr),
                .wen_in   (bank_write_en),
                .wmask_in (wmask),
                .rclk     (clk),
                .wclk     (clk)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rdata_out(rdata),
                .raddr_in (raddr),
                .ren_in   (bank_read_en),
                .wdata_in (wdata),
                .waddr_in (waddr),
                .wen_in   (bank_write_en),
                .wmask_in (wmask),
                .rclk     (clk),
                .wclk     (clk)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rdata_out(rdata),
                .raddr_in (raddr),
                .ren_in   (bank_read_en),
                .wdata_in (wdata),
                .waddr_in (waddr),
                .wen_in   (bank_write_en),
                .wmask_in (wmask),
                .rclk     (clk),
                .wclk     (clk)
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
