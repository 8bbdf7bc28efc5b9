// =============================================================================
// tb_nodeplane_import_if.sv  Import record port of the store testbench
// =============================================================================

// The testbench module drives these signals through the send task, and hands
// positions and beat indices over as int, of which the port keeps the low bits
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */

interface tb_nodeplane_import_if
  import dgv_pkg::*;
#(
    parameter int PosWidth = RowWidth
) (
    input logic clk
);
  logic                    valid;
  logic                    side;
  logic [    PosWidth-1:0] pos;
  logic [             4:0] beat;
  logic [AxiDataWidth-1:0] data;
  logic                    ready;
  logic                    stop;

  initial begin
    valid = 1'b0;
    side  = 1'b0;
    pos   = '0;
    beat  = '0;
    data  = '0;
  end

  // One beat, held from a falling edge until it is taken or the stream stops
  task automatic send(input logic side_value, input int pos_value, input int beat_value,
                      input logic [AxiDataWidth-1:0] data_value);
    valid = 1'b1;
    side  = side_value;
    pos   = PosWidth'(pos_value);
    beat  = 5'(beat_value);
    data  = data_value;
    do begin
      @(posedge clk);
    end while (!ready && !stop);
    @(negedge clk);
    valid = 1'b0;
  endtask
endinterface
