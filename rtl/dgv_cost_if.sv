// =============================================================================
// dgv_cost_if.sv
// Data-cost stream: cost channel, pyramid unit, cost store
// =============================================================================

interface dgv_cost_if #(
    parameter int Columns = 2
);
  import dgv_pkg::*;

  // One beat: CostLanes disparities (d_base .. d_base+7) of Columns adjacent columns
  // of one row. Lanes beyond L-1 and columns beyond col_count carry don't-care values.
  // row is tile-local and col is the first column at the beat's level. At levels 3
  // and 4 a pass that lies wholly beyond the frame is sent with col_count = 0.
  logic                                                       valid;
  logic                                                       ready;
  logic [       LevelWidth-1:0]                               level;
  logic [           RowWidth:0]                               row;
  logic [           XWidth-1:0]                               col;
  logic [$clog2(Columns+1)-1:0]                               col_count;
  logic [     DispIdxWidth-1:0]                               d_base;
  logic [          Columns-1:0][CostLanes-1:0][CostWidth-1:0] cost;
  logic                                                       last;

  modport source(
      output valid,
      input ready,
      output level,
      output row,
      output col,
      output col_count,
      output d_base,
      output cost,
      output last
  );

  modport sink(
      input valid,
      output ready,
      input level,
      input row,
      input col,
      input col_count,
      input d_base,
      input cost,
      input last
  );
endinterface
