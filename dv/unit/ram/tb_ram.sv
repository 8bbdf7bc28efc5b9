// =============================================================================
// tb_ram.sv  Unit testbench of the RAM wrappers
// =============================================================================

module tb_ram;

  localparam int WatchdogCycles = 1_000_000;

  logic clk;
  int   cycles;
  logic done_1r1w_flops;
  logic done_1r1w_macros;
  logic done_1rw_flops;
  logic done_1rw_macros;
  logic done_masked_flops;
  logic done_masked_fields;
  logic done_masked_bytes;

  initial begin
    clk = 0;
    forever #1.25ns clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 20000;
    end
  end

  // Flop arrays
  tb_ram_1r1w_lane #(
      .Width(12),
      .Depth(20)
  ) u_1r1w_flops (
      .clk   (clk),
      .cycles(cycles),
      .done  (done_1r1w_flops)
  );

  tb_ram_1rw_lane #(
      .Width(16),
      .Depth(32)
  ) u_1rw_flops (
      .clk   (clk),
      .cycles(cycles),
      .done  (done_1rw_flops)
  );

  // Macro tiles: two banks of two padded slices, three banks of one slice
  tb_ram_1r1w_lane #(
      .Width(72),
      .Depth(200)
  ) u_1r1w_macros (
      .clk   (clk),
      .cycles(cycles),
      .done  (done_1r1w_macros)
  );

  tb_ram_1rw_lane #(
      .Width(40),
      .Depth(300)
  ) u_1rw_macros (
      .clk   (clk),
      .cycles(cycles),
      .done  (done_1rw_macros)
  );

  // Write masks: fields of a flop array, 16-bit slots of two macro banks, and
  // bytes across padded slices
  tb_ram_1r1w_lane #(
      .Width    (12),
      .Depth    (20),
      .MaskWidth(3)
  ) u_masked_flops (
      .clk   (clk),
      .cycles(cycles),
      .done  (done_masked_flops)
  );

  tb_ram_1r1w_lane #(
      .Width    (64),
      .Depth    (256),
      .MaskWidth(4)
  ) u_masked_fields (
      .clk   (clk),
      .cycles(cycles),
      .done  (done_masked_fields)
  );

  tb_ram_1r1w_lane #(
      .Width    (72),
      .Depth    (200),
      .MaskWidth(9)
  ) u_masked_bytes (
      .clk   (clk),
      .cycles(cycles),
      .done  (done_masked_bytes)
  );

  // End of test
  initial begin
    wait (done_1r1w_flops === 1 && done_1r1w_macros === 1 && done_1rw_flops === 1
          && done_1rw_macros === 1 && done_masked_flops === 1 && done_masked_fields === 1
          && done_masked_bytes === 1);
    @(negedge clk);
    $display("TEST PASSED");
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

endmodule
