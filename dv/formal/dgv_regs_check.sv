// =============================================================================
// dgv_regs_check.sv
// Free-latency stand-in for the descriptor check in proofs
// =============================================================================

// The register proof reads this module in place of the RTL descriptor check.
// It answers every start with a free reason after 1 to CheckLimit cycles,
// which covers every answer and latency of the real check.
module dgv_regs_check
  import dgv_pkg::*;
#(
    parameter int CheckLimit = 6
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      start,
    input  job_desc_t desc,
    output logic      done,
    output reason_e   reason
);

  (* anyseq *) logic    finish;
  (* anyseq *) reason_e answer;

  logic busy;
  int   cycles;
  logic unused_desc;

  assign unused_desc = ^desc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy   <= 1'b0;
      done   <= 1'b0;
      reason <= ReasonNone;
      cycles <= 0;
    end else begin
      done <= 1'b0;
      if (start) begin
        busy   <= 1'b1;
        cycles <= 1;
      end else if (busy && (finish || cycles == CheckLimit)) begin
        busy   <= 1'b0;
        done   <= 1'b1;
        reason <= answer;
      end else if (busy) begin
        cycles <= cycles + 1;
      end
    end
  end

endmodule
