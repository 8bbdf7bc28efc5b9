// =============================================================================
// dgv_wdma_cover.sv
// Cover points of the write DMA
// =============================================================================

module dgv_wdma_cover #(
    parameter int NumClients = 2
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [NumClients-1:0] eligible,
    input logic                  awvalid,
    input logic                  awready,
    input logic                  wvalid,
    input logic                  wready,
    input logic                  bvalid,
    input logic [           1:0] bresp,
    input logic                  stop,
    input logic                  flush,
    input logic                  idle,
    input logic                  table_full,
    input logic                  table_empty,
    input logic                  p_valid,
    input logic                  read_overlap
);

  localparam logic [1:0] RespSlave = 2'b10;
  localparam logic [1:0] RespDecode = 2'b11;

  logic settled;
  logic checking;
  logic stopped_busy;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  assign checking = rst_n && settled;

  // A stop that found writes in the table, until the unit is idle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stopped_busy <= 1'b0;
    end else if (stop && !table_empty) begin
      stopped_busy <= 1'b1;
    end else if (idle) begin
      stopped_busy <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------
  c_all_clients_eligible :
  cover property (@(posedge clk) disable iff (!checking) eligible == '1);

  c_table_full :
  cover property (@(posedge clk) disable iff (!checking) table_full);

  c_aw_stalled :
  cover property (@(posedge clk) disable iff (!checking) awvalid && !awready);

  c_w_stalled :
  cover property (@(posedge clk) disable iff (!checking) wvalid && !wready);

  c_read_interlock :
  cover property (@(posedge clk) disable iff (!checking) p_valid && read_overlap);

  // ---------------------------------------------------------------------------
  // Errors, stop and reset
  // ---------------------------------------------------------------------------
  c_slave_error :
  cover property (@(posedge clk) disable iff (!checking) bvalid && (bresp == RespSlave));

  c_decode_error :
  cover property (@(posedge clk) disable iff (!checking) bvalid && (bresp == RespDecode));

  c_flush_with_table :
  cover property (@(posedge clk) disable iff (!checking) flush && !table_empty);

  c_idle_after_stop :
  cover property (@(posedge clk) disable iff (!checking) stopped_busy && idle);

  c_reset_in_traffic :
  cover property (@(posedge clk) disable iff (1'b0) !rst_n && $past(checking && !table_empty));

endmodule

bind dgv_wdma dgv_wdma_cover #(
    .NumClients(NumClients)
) u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .eligible    (eligible),
    .awvalid     (axi.awvalid),
    .awready     (axi.awready),
    .wvalid      (axi.wvalid),
    .wready      (axi.wready),
    .bvalid      (axi.bvalid),
    .bresp       (axi.bresp),
    .stop        (ctrl.stop),
    .flush       (ctrl.flush),
    .idle        (ctrl.idle),
    .table_full  (table_full),
    .table_empty (table_empty),
    .p_valid     (p_valid_q),
    .read_overlap(read_overlap)
);
