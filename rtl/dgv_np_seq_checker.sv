// =============================================================================
// dgv_np_seq_checker.sv  Assertions on the store's selection credits
// =============================================================================

module dgv_np_seq_checker #(
    parameter int Credits     = 4,
    parameter int CreditWidth = 3
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   flushing,
    input logic                   credit_return,
    input logic                   credit_take,
    input logic [CreditWidth-1:0] credits
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || flushing);

  // Credits lent and returned
  a_credit_held :
  assert property (credit_take |-> credits != '0)
  else $error("zigzag with final nodes started without a selection credit");

  a_credit_bound :
  assert property (credits <= CreditWidth'(Credits))
  else $error("%0d selection credits, more than the %0d queue slots", credits, Credits);

  a_credit_return :
  assert property (credit_return && !credit_take |-> credits != CreditWidth'(Credits))
  else $error("selection returned a credit that the store never lent");

endmodule

bind dgv_np_seq dgv_np_seq_checker #(
    .Credits    (Credits),
    .CreditWidth(CreditWidth)
) u_np_seq_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .flushing     (flushing),
    .credit_return(credit_return),
    .credit_take  (credit_take),
    .credits      (credits)
);
