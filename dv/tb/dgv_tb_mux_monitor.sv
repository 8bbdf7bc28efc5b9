// =============================================================================
// dgv_tb_mux_monitor.sv  Client-side checks of an engine request mux
// =============================================================================

module dgv_tb_mux_monitor
  import dgv_pkg::*;
#(
    parameter int    Engine = 0,
    parameter string Kind   = "read"
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clear,
    input  logic        [1:0]       valid,
    input  logic        [1:0]       ready,
    input  addr_t       [1:0]       address,
    input  logic        [1:0][ 4:0] beats,
    input  logic        [1:0][15:0] tag,
    output int unsigned             both_cycles,
    output int unsigned             shared_grants,
    output int unsigned             faults
);

  // ---------------------------------------------------------------------------
  // Request seen in the previous cycle
  // ---------------------------------------------------------------------------
  logic  [1:0]       waited;
  addr_t [1:0]       waited_address;
  logic  [1:0][ 4:0] waited_beats;
  logic  [1:0][15:0] waited_tag;
  logic              cleared;
  logic              taken_once;
  logic              last_taken;

  initial begin
    both_cycles   = 0;
    shared_grants = 0;
    faults        = 0;
  end

  function automatic void fault(input string text);
    faults++;
    $error("engine %0d %s mux: %s", Engine, Kind, text);
  endfunction

  // ---------------------------------------------------------------------------
  // Checks and counts
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      waited     <= '0;
      cleared    <= 1'b1;
      taken_once <= 1'b0;
      last_taken <= 1'b0;
    end else begin
      // A flush lets a client withdraw a request that was not taken
      if (!clear && !cleared) begin
        for (int client = 0; client < 2; client++) begin
          if (waited[client] && !valid[client]) begin
            fault($sformatf(
                  "client %0d withdrew its request at %h before it was taken",
                  client,
                  waited_address[client]
                  ));
          end else if (waited[client] && (address[client] != waited_address[client] ||
                                          beats[client] != waited_beats[client] ||
                                          tag[client] != waited_tag[client])) begin
            fault($sformatf(
                  "client %0d changed its request from %h, %0d beats, tag %h to %h, %0d beats, tag %h while it waited",
                  client,
                  waited_address[client],
                  waited_beats[client],
                  waited_tag[client],
                  address[client],
                  beats[client],
                  tag[client]
                  ));
          end
        end
      end

      if (!clear && valid == 2'b11) begin
        both_cycles <= both_cycles + 1;
        if (ready != '0) begin
          shared_grants <= shared_grants + 1;
          if (taken_once && ready[last_taken]) begin
            fault($sformatf("client %0d taken twice in a row while both clients asked", last_taken
                  ));
          end
        end
      end

      // The turn after a flush is not specified, so the history starts again
      if (clear) begin
        taken_once <= 1'b0;
      end else if (ready[0] || ready[1]) begin
        taken_once <= 1'b1;
        last_taken <= ready[1];
      end
      waited         <= valid & ~ready;
      waited_address <= address;
      waited_beats   <= beats;
      waited_tag     <= tag;
      cleared        <= clear;
    end
  end

endmodule
