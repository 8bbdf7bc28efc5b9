// =============================================================================
// tb_gate_reset.sv  Reset of the gate netlist from unknown state
// =============================================================================

// Data outputs are left unread, because only the control outputs are checked
/* verilator lint_off UNUSEDSIGNAL */

module tb_gate_reset;

  localparam int ResetCycles = 16;
  localparam int IdleCycles = 64;

  logic        clk;
  logic        rst_n;
  logic        irq;
  logic [ 9:0] handshake;
  logic [10:0] control;

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = ~clk;
  end

  dgv_tb_axil_if axil (
      .clk  (clk),
      .rst_n(rst_n)
  );

  dgv_tb_axi_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );

  dgv_tb_top_wrap dut (
      .clk  (clk),
      .rst_n(rst_n),
      .irq  (irq),
      .axil (axil),
      .axi  (axi)
  );

  // ---------------------------------------------------------------------------
  // Control outputs
  // ---------------------------------------------------------------------------
  assign handshake = {
    axil.awready,
    axil.wready,
    axil.bvalid,
    axil.arready,
    axil.rvalid,
    axi.awvalid,
    axi.wvalid,
    axi.bready,
    axi.arvalid,
    axi.rready
  };

  assign control = {irq, handshake};

  // ---------------------------------------------------------------------------
  // Idle ports
  // ---------------------------------------------------------------------------
  initial begin
    {axil.awaddr, axil.awprot, axil.awvalid} = '0;
    {axil.wdata, axil.wstrb, axil.wvalid, axil.bready} = '0;
    {axil.araddr, axil.arprot, axil.arvalid, axil.rready} = '0;
    {axi.awready, axi.wready, axi.arready} = '0;
    {axi.bid, axi.bresp, axi.bvalid} = '0;
    {axi.rid, axi.rdata, axi.rresp, axi.rlast, axi.rvalid} = '0;
  end

  // ---------------------------------------------------------------------------
  // Reset and checks
  // ---------------------------------------------------------------------------
  int errors = 0;

  // The reset registers take rst_n at the first edge, which clears the handshake
  // outputs, and the units take their reset at the second edge
  initial begin
    rst_n = 1'b0;
    #1ps $display("control outputs at the start %b", control);
    @(posedge clk);
    @(negedge clk);
    if ($isunknown(handshake) || handshake != '0) begin
      $error("handshake outputs %b after the first edge in reset", handshake);
      errors++;
    end

    repeat (ResetCycles) begin
      @(negedge clk);
      if ($isunknown(control) || control != '0) begin
        $error("control outputs %b in reset", control);
        errors++;
      end
    end

    // Low until the reset registers take the released rst_n at the next edge
    rst_n = 1'b1;
    #1ps;
    if ($isunknown(handshake) || handshake != '0) begin
      $error("handshake outputs %b before the reset registers leave reset", handshake);
      errors++;
    end

    repeat (IdleCycles) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        $error("control outputs %b after reset", control);
        errors++;
      end
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED, %0d errors", errors);
    $finish;
  end

endmodule
