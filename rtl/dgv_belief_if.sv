// =============================================================================
// dgv_belief_if.sv
// Beliefs from the processing elements to disparity selection
// =============================================================================

interface dgv_belief_if;
  import dgv_pkg::*;

  // Queue slots of selection, each lent to the store as one credit
  localparam int Credits = 4;

  // One beat per first-pass beat; never back-pressured
  logic                                        valid;
  logic                                        first;
  logic                                        last;
  logic                                        descending;
  logic       [DispIdxWidth-1:0]               d;
  logic       [       NumPe-1:0][MsgWidth-1:0] belief;
  node_info_t                                  info;

  // One credit back to the store's sequencer for every queue slot freed
  logic                                        credit;

  modport source(
      output valid,
      output first,
      output last,
      output descending,
      output d,
      output belief,
      output info
  );

  modport sink(
      input valid,
      input first,
      input last,
      input descending,
      input d,
      input belief,
      input info,
      output credit
  );

  modport store(input credit);

  modport array(
      output valid,
      output first,
      output last,
      output descending,
      output d,
      output belief,
      output info,
      input credit
  );
endinterface
