// =============================================================================
// dgv_rdma_cover.sv
// Cover points of the read DMA
// =============================================================================

module dgv_rdma_cover #(
    parameter int NumClients = 2,
    parameter int Slots = 16
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [NumClients-1:0] request_valid,
    input logic                  arvalid,
    input logic                  arready,
    input logic                  rvalid,
    input logic [           1:0] rresp,
    input logic                  stop,
    input logic                  flush,
    input logic                  idle,
    input logic [NumClients-1:0] queue_empty,
    input logic [NumClients-1:0] head_hold,
    input logic [NumClients-1:0] issue,
    input logic [     Slots-1:0] slot_busy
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

  // A stop that found bursts outstanding, until the unit is idle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stopped_busy <= 1'b0;
    end else if (stop && (slot_busy != '0)) begin
      stopped_busy <= 1'b1;
    end else if (idle) begin
      stopped_busy <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------
  c_all_clients_request :
  cover property (@(posedge clk) disable iff (!checking) request_valid == '1);

  c_every_slot_busy :
  cover property (@(posedge clk) disable iff (!checking) slot_busy == '1);

  c_ar_stalled :
  cover property (@(posedge clk) disable iff (!checking) arvalid && !arready);

  c_hazard_hold :
  cover property (@(posedge clk) disable iff (!checking) (head_hold != '0) && !stop);

  // Another client issues past a held read
  c_issue_beside_hold :
  cover property (@(posedge clk) disable iff (!checking) (issue != '0) && (head_hold & ~issue) != '0);

  // ---------------------------------------------------------------------------
  // Errors, stop and reset
  // ---------------------------------------------------------------------------
  c_slave_error :
  cover property (@(posedge clk) disable iff (!checking) rvalid && (rresp == RespSlave));

  c_decode_error :
  cover property (@(posedge clk) disable iff (!checking) rvalid && (rresp == RespDecode));

  c_flush_pending :
  cover property (@(posedge clk) disable iff (!checking) flush && (queue_empty != '1));

  c_idle_after_stop :
  cover property (@(posedge clk) disable iff (!checking) stopped_busy && idle);

  c_reset_in_traffic :
  cover property (@(posedge clk) disable iff (1'b0) !rst_n && $past(checking && (slot_busy != '0)));

endmodule

bind dgv_rdma dgv_rdma_cover #(
    .NumClients(NumClients),
    .Slots(Slots)
) u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .request_valid(request_valid),
    .arvalid      (axi.arvalid),
    .arready      (axi.arready),
    .rvalid       (axi.rvalid),
    .rresp        (axi.rresp),
    .stop         (ctrl.stop),
    .flush        (ctrl.flush),
    .idle         (ctrl.idle),
    .queue_empty  (~head_valid),
    .head_hold    (head_hold),
    .issue        (queue_pop),
    .slot_busy    (slot_busy)
);
