// =============================================================================
// dgv_request_mux.sv  Two clients onto one registered request port
// =============================================================================

// Ties go to the client not taken last, starting with client 1 after reset.
// The register holds a request that waits, so neither client sees its
// request change once taken. The output tag carries the client in its top bit.
module dgv_request_mux
  import dgv_pkg::*;
#(
    parameter int TagWidth = 7
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic hold,

    // Clients
    input  logic  [         1:0] in_valid,
    output logic  [         1:0] in_ready,
    input  addr_t                in_addr [2],
    input  logic  [         4:0] in_beats[2],
    input  logic  [TagWidth-1:0] in_tag  [2],

    // Request register
    output logic               out_valid,
    input  logic               out_ready,
    output addr_t              out_addr,
    output logic  [       4:0] out_beats,
    output logic  [TagWidth:0] out_tag,

    // Client taken in this cycle
    output logic load,
    output logic pick
);

  logic last_pick;

  always_comb begin
    pick = in_valid[1];
    if (in_valid == 2'b11) pick = !last_pick;
  end

  assign load     = (!out_valid || out_ready) && !clear && !hold && (in_valid != '0);
  assign in_ready = {load && pick, load && !pick};

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid <= 1'b0;
      last_pick <= 1'b0;
    end else if (load) begin
      out_valid <= 1'b1;
      last_pick <= pick;
    end else if (out_ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out_addr  <= in_addr[pick];
      out_beats <= in_beats[pick];
      out_tag   <= {pick, in_tag[pick]};
    end
  end

endmodule
