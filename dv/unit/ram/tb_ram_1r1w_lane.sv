// =============================================================================
// tb_ram_1r1w_lane.sv  Random checker of one dgv_ram_1r1w instance
// =============================================================================

module tb_ram_1r1w_lane #(
    parameter int Width = 8,
    parameter int Depth = 16,
    parameter int MaskWidth = 1
) (
    input  logic clk,
    input  int   cycles,
    output logic done
);

  localparam int AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int FieldWidth = Width / MaskWidth;

  logic                 write_en;
  logic [AddrWidth-1:0] write_addr;
  logic [    Width-1:0] write_data;
  logic [MaskWidth-1:0] write_mask;
  logic                 read_en;
  logic [AddrWidth-1:0] read_addr;
  logic [    Width-1:0] read_data;

  dgv_ram_1r1w #(
      .Width    (Width),
      .Depth    (Depth),
      .MaskWidth(MaskWidth)
  ) dut (
      .clk       (clk),
      .write_en  (write_en),
      .write_addr(write_addr),
      .write_data(write_data),
      .write_mask(write_mask),
      .read_en   (read_en),
      .read_addr (read_addr),
      .read_data (read_data)
  );

  // Reference array; a word counts as written once every field has been
  logic [    Width-1:0] expected_memory[Depth];
  bit   [MaskWidth-1:0] written        [Depth];

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int bit_index = 0; bit_index < Width; bit_index += 32) begin
      word = Width'({word, $urandom()});
    end
    return word;
  endfunction

  initial begin
    automatic bit               check_pending = 0;
    automatic logic [Width-1:0] expected_data;
    automatic int               reads_checked = 0;

    done     = 0;
    write_en = 0;
    read_en  = 0;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);

      // Check the read issued last cycle
      if (check_pending) begin
        reads_checked++;
        if (read_data !== expected_data) begin
          $error("1r1w %0dx%0d mask %0d: read 0x%0h, expected 0x%0h", Depth, Width, MaskWidth,
                 read_data, expected_data);
        end
      end

      // Next operation
      write_en   = ($urandom_range(0, 3) != 0);
      write_addr = AddrWidth'($urandom_range(0, Depth - 1));
      write_data = random_word();
      write_mask = ($urandom_range(0, 1) == 0) ? '1 : MaskWidth'({$urandom(), $urandom()});
      read_en    = ($urandom_range(0, 3) != 0);
      if ($urandom_range(0, 7) == 0) begin
        read_addr = write_addr;
      end else begin
        read_addr = AddrWidth'($urandom_range(0, Depth - 1));
      end

      // Same-address read sees the old word
      check_pending = read_en && (written[read_addr] == '1);
      expected_data = expected_memory[read_addr];
      if (write_en) begin
        for (int field = 0; field < MaskWidth; field++) begin
          if (write_mask[field]) begin
            expected_memory[write_addr][field*FieldWidth+:FieldWidth] =
                write_data[field*FieldWidth+:FieldWidth];
            written[write_addr][field] = 1'b1;
          end
        end
      end
    end

    write_en = 0;
    read_en  = 0;
    $display("1r1w %0dx%0d mask %0d: %0d reads checked", Depth, Width, MaskWidth, reads_checked);
    done = 1;
  end

endmodule
