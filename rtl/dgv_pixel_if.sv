// =============================================================================
// dgv_pixel_if.sv
// Filtered level-1 pixels from post-filter to upsampler
// =============================================================================

interface dgv_pixel_if #(
    parameter int Lanes = 4
);
  import dgv_pkg::*;

  // Lanes adjacent pixels of one row, left to right; count pixels are valid
  // (fewer only in the last group of a row). Rows come top to bottom.
  logic                                         valid;
  logic                                         ready;
  logic [          Lanes-1:0][DispOutWidth-1:0] disp;
  logic [          Lanes-1:0][   ConfWidth-1:0] conf;
  logic [$clog2(Lanes+1)-1:0]                   count;
  logic                                         row_last;
  logic                                         frame_last;

  modport source(
      output valid,
      input ready,
      output disp,
      output conf,
      output count,
      output row_last,
      output frame_last
  );

  modport sink(
      input valid,
      output ready,
      input disp,
      input conf,
      input count,
      input row_last,
      input frame_last
  );
endinterface
