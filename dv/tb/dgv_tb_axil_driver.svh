// =============================================================================
// dgv_tb_axil_driver.svh  AXI4-Lite register driver
// =============================================================================

class dgv_tb_axil_driver;
  virtual dgv_tb_axil_if vif;
  virtual dgv_tb_ctrl_if ctrl;

  int unsigned           max_gap;
  int unsigned           timeout_cycles;
  bit                    fast_next;
  bit                    write_busy;
  bit                    read_busy;
  int unsigned           last_write_latency;

  function new(virtual dgv_tb_axil_if bus, virtual dgv_tb_ctrl_if control);
    vif  = bus;
    ctrl = control;
    if (!$value$plusargs("AXIL_GAP=%d", max_gap)) max_gap = 3;
    timeout_cycles     = 4000;
    fast_next          = 0;
    write_busy         = 0;
    read_busy          = 0;
    last_write_latency = 0;
    vif.awvalid        = 1'b0;
    vif.wvalid         = 1'b0;
    vif.bready         = 1'b0;
    vif.arvalid        = 1'b0;
    vif.rready         = 1'b0;
    vif.awaddr         = AxilAddrWidth'($urandom);
    vif.awprot         = 3'($urandom);
    vif.wdata          = $urandom;
    vif.wstrb          = 4'($urandom);
    vif.araddr         = AxilAddrWidth'($urandom);
    vif.arprot         = 3'($urandom);
  endfunction

  // One clock edge; a reset seen on it abandons the access
  task tick(inout bit dropped, inout int unsigned waited);
    @(posedge vif.clk);
    if (!vif.rst_n) dropped = 1;
    waited++;
    if (waited > timeout_cycles) $fatal(1, "axil: no handshake within %0d cycles", timeout_cycles);
  endtask

  function int unsigned gap(input bit fast);
    return fast ? 0 : $urandom_range(max_gap);
  endfunction

  // ---------------------------------------------------------------------------
  // Write: address and data in either order, then the response
  // ---------------------------------------------------------------------------
  task write(input logic [AxilAddrWidth-1:0] address, input logic [31:0] data,
             input logic [3:0] strobe, output logic [1:0] resp, output bit completed);
    bit          fast = fast_next;
    bit          dropped = 0;
    int unsigned waited = 0;
    int unsigned address_gap;
    int unsigned data_gap;
    int unsigned response_gap;
    longint      accepted_cycle;
    longint      response_cycle = -1;

    fast_next = 0;
    completed = 0;
    resp      = 2'bxx;
    while (write_busy) @(posedge vif.clk);
    write_busy   = 1;
    address_gap  = gap(fast);
    data_gap     = gap(fast);
    response_gap = gap(fast);

    fork
      begin
        for (int i = 0; i < int'(address_gap) && !dropped; i++) tick(dropped, waited);
        if (!dropped) begin
          vif.awaddr  <= address;
          vif.awprot  <= 3'($urandom);
          vif.awvalid <= 1'b1;
          do tick(dropped, waited); while (!dropped && !vif.awready);
          vif.awvalid <= 1'b0;
          vif.awaddr  <= AxilAddrWidth'($urandom);
        end
      end
      begin
        for (int i = 0; i < int'(data_gap) && !dropped; i++) tick(dropped, waited);
        if (!dropped) begin
          vif.wdata  <= data;
          vif.wstrb  <= strobe;
          vif.wvalid <= 1'b1;
          do tick(dropped, waited); while (!dropped && !vif.wready);
          vif.wvalid <= 1'b0;
          vif.wdata  <= $urandom;
          vif.wstrb  <= 4'($urandom);
        end
      end
    join
    accepted_cycle = ctrl.cycle;

    for (int i = 0; i < int'(response_gap) && !dropped; i++) begin
      tick(dropped, waited);
      if (vif.bvalid && response_cycle < 0) response_cycle = ctrl.cycle;
    end
    if (!dropped) begin
      vif.bready <= 1'b1;
      do begin
        tick(dropped, waited);
        if (vif.bvalid && response_cycle < 0) response_cycle = ctrl.cycle;
      end while (!dropped && !vif.bvalid);
      vif.bready <= 1'b0;
      if (!dropped) begin
        resp               = vif.bresp;
        completed          = 1;
        last_write_latency = int'(response_cycle - accepted_cycle);
      end
    end
    write_busy = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------
  task read(input logic [AxilAddrWidth-1:0] address, output logic [31:0] data,
            output logic [1:0] resp, output bit completed);
    bit          fast = fast_next;
    bit          dropped = 0;
    int unsigned waited = 0;
    int unsigned address_gap;
    int unsigned response_gap;

    fast_next = 0;
    completed = 0;
    data      = 'x;
    resp      = 2'bxx;
    while (read_busy) @(posedge vif.clk);
    read_busy    = 1;
    address_gap  = gap(fast);
    response_gap = gap(fast);

    for (int i = 0; i < int'(address_gap) && !dropped; i++) tick(dropped, waited);
    if (!dropped) begin
      vif.araddr  <= address;
      vif.arprot  <= 3'($urandom);
      vif.arvalid <= 1'b1;
      if (response_gap == 0) vif.rready <= 1'b1;
      do tick(dropped, waited); while (!dropped && !vif.arready);
      vif.arvalid <= 1'b0;
      vif.araddr  <= AxilAddrWidth'($urandom);
    end
    if (!dropped) begin
      for (int i = 0; i < int'(response_gap) && !dropped; i++) tick(dropped, waited);
      vif.rready <= 1'b1;
      while (!dropped && !(vif.rvalid && vif.rready)) tick(dropped, waited);
      if (!dropped) begin
        data      = vif.rdata;
        resp      = vif.rresp;
        completed = 1;
      end
    end
    vif.rready <= 1'b0;
    read_busy = 0;
  endtask
endclass
