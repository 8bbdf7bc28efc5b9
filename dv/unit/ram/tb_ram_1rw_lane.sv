// =============================================================================
// tb_ram_1rw_lane.sv  Random checker of one dgv_ram_1rw instance
// =============================================================================

module tb_ram_1rw_lane #(
    parameter int Width = 8,
    parameter int Depth = 16
) (
    input  logic clk,
    input  int   cycles,
    output logic done
);

  localparam int AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic                 en;
  logic                 write_en;
  logic [AddrWidth-1:0] addr;
  logic [    Width-1:0] write_data;
  logic [    Width-1:0] read_data;

  dgv_ram_1rw #(
      .Width(Width),
      .Depth(Depth)
  ) dut (
      .clk       (clk),
      .en        (en),
      .write_en  (write_en),
      .addr      (addr),
      .write_data(write_data),
      .read_data (read_data)
  );

  // Reference array
  logic [Width-1:0] expected_memory[Depth];
  bit               written        [Depth];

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
    en       = 0;
    write_en = 0;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);

      // Check the read issued last cycle
      if (check_pending) begin
        reads_checked++;
        if (read_data !== expected_data) begin
          $error("1rw %0dx%0d: read 0x%0h, expected 0x%0h", Depth, Width, read_data, expected_data);
        end
      end

      // Next operation
      en            = ($urandom_range(0, 4) != 0);
      write_en      = ($urandom_range(0, 1) != 0);
      addr          = AddrWidth'($urandom_range(0, Depth - 1));
      write_data    = random_word();

      check_pending = en && !write_en && written[addr];
      expected_data = expected_memory[addr];
      if (en && write_en) begin
        expected_memory[addr] = write_data;
        written[addr]         = 1;
      end
    end

    en = 0;
    $display("1rw %0dx%0d: %0d reads checked", Depth, Width, reads_checked);
    done = 1;
  end

endmodule
