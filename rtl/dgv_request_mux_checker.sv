// =============================================================================
// dgv_request_mux_checker.sv  Assertions on the two-client request mux
// =============================================================================

module dgv_request_mux_checker
  import dgv_pkg::*;
#(
    parameter int TagWidth = 7
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic  [       1:0] in_valid,
    input logic  [       1:0] in_ready,
    input logic               out_valid,
    input logic               out_ready,
    input addr_t              out_addr,
    input logic  [       4:0] out_beats,
    input logic  [TagWidth:0] out_tag
);

  default clocking @(posedge clk);
  endclocking

  logic settled;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  default disable iff (!rst_n || !settled || clear); a_one_taken :
  assert property (in_ready != 2'b11)
  else $error("both clients taken in one cycle");

  a_taken_requested :
  assert property ((in_ready & ~in_valid) == '0)
  else $error("client taken without a request");

  a_request_held :
  assert property (out_valid && !out_ready |=> out_valid && $stable(
      out_addr
  ) && $stable(
      out_beats
  ) && $stable(
      out_tag
  ))
  else $error("request withdrawn or changed before it was taken");

endmodule

bind dgv_request_mux dgv_request_mux_checker #(
    .TagWidth(TagWidth)
) u_request_mux_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_addr (out_addr),
    .out_beats(out_beats),
    .out_tag  (out_tag)
);
