// =============================================================================
// dgv_np_array.sv
// Node-plane store and message array of one engine
// =============================================================================

module dgv_np_array
  import dgv_pkg::*;
  import dgv_np_pkg::*;
#(
    parameter int Rows      = NumPe,
    parameter int ChainHops = DefaultChainHops
) (
    input logic               clk,
    input logic               rst_n,
          dgv_tile_if.engine  tile,
          dgv_cost_if.sink    cost_in,
          dgv_bnd_if.store    bnd,
          dgv_belief_if.array belief
);

  localparam int Groups = NumGroups * Rows / NumPe;
  localparam int Pairs = GroupRows / 2;

  initial begin
    assert (Groups * GroupRows == Rows)
    else $error("dgv_np_array: Rows %0d is not a multiple of %0d", Rows, GroupRows);
    assert ((ChainHops >= 1) && (ChainHops <= MaxChainHops))
    else $error("dgv_np_array: ChainHops %0d outside 1 to %0d", ChainHops, MaxChainHops);
  end

  // ---------------------------------------------------------------------------
  // Core
  // ---------------------------------------------------------------------------
  localparam int Parents = Pairs + 2;
  localparam int ProductWidth = SlopeWidth + DispIdxWidth;

  np_control_t                                                      control;
  logic        [CostWordWidth-1:0]                                  cost_word;
  logic        [ AxiDataWidth-1:0]                                  import_data;
  logic        [       Groups-1:0][  Parents-1:0][ProductWidth-1:0] terms;
  logic        [              1:0][ MsgWidth-1:0]                   horiz_value;
  logic        [              1:0][NormWidth-1:0]                   horiz_norm;
  logic                                                             result_norm_valid;
  logic        [              1:0][ MsgWidth-1:0]                   sender_msg;
  logic        [              1:0][NormWidth-1:0]                   sender_norm;
  logic        [ AxiDataWidth-1:0]                                  drain_word;
  logic        [    NormWidth-1:0]                                  drain_norm;
  logic        [       Groups-1:0]                                  group_idle;

  dgv_np_core #(
      .Rows     (Rows),
      .ChainHops(ChainHops),
      .Credits  (belief.Credits)
  ) u_core (
      .clk              (clk),
      .rst_n            (rst_n),
      .tile             (tile),
      .cost_in          (cost_in),
      .bnd              (bnd),
      .credit_return    (belief.credit),
      .control          (control),
      .cost_word        (cost_word),
      .import_data      (import_data),
      .terms            (terms),
      .horiz_value      (horiz_value),
      .horiz_norm       (horiz_norm),
      .result_norm_valid(result_norm_valid),
      .sender_msg       (sender_msg),
      .sender_norm      (sender_norm),
      .drain_word       (drain_word),
      .drain_norm       (drain_norm),
      .group_idle       (group_idle),
      .belief_valid     (belief.valid),
      .belief_first     (belief.first),
      .belief_last      (belief.last),
      .belief_descending(belief.descending),
      .belief_d         (belief.d),
      .belief_info      (belief.info)
  );

  // ---------------------------------------------------------------------------
  // Groups, each with its own chains
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [CostWordWidth-1:0]             cost_word;
    logic [AxiDataWidth-1:0]              import_data;
    logic [Parents-1:0][ProductWidth-1:0] terms;
    logic [1:0][MsgWidth-1:0]             horiz_value;
    logic [1:0][NormWidth-1:0]            horiz_norm;
  } inbound_t;

  typedef struct packed {
    logic result_norm_valid;
    logic idle;
  } outbound_flags_t;

  typedef struct packed {
    logic [1:0][MsgWidth-1:0]           sender_msg;
    logic [1:0][NormWidth-1:0]          sender_norm;
    logic [NormWidth-1:0]               drain_norm;
    logic [GroupRows-1:0][MsgWidth-1:0] exit_word;
  } outbound_t;

  np_edge_t        [  Groups-1:0] north_out;
  np_edge_t        [  Groups-1:0] south_out;
  logic            [MsgWidth-1:0] copy_word;
  outbound_flags_t [  Groups-1:0] flags_back;
  outbound_t       [  Groups-1:0] data_back;
  logic            [  Groups-1:0] flags_result_norm_valid;

  for (genvar g = 0; g < Groups; g++) begin : g_group
    inbound_t        inbound;
    inbound_t        inbound_edge;
    np_control_t     control_edge;
    outbound_flags_t flags_exit;
    outbound_t       data_exit;
    np_edge_t        north_in;
    np_edge_t        south_in;
    logic            group_rst_n;

    // The group enters reset with the core and leaves it ChainHops cycles
    // later, with the first word that the core issued after its own reset
    dgv_np_chain #(
        .Width(1),
        .Hops (ChainHops),
        .Reset(1'b1)
    ) u_reset_chain (
        .clk  (clk),
        .rst_n(rst_n),
        .in   (1'b1),
        .out  (group_rst_n)
    );

    always_comb begin
      inbound.cost_word   = cost_word;
      inbound.import_data = import_data;
      inbound.terms       = terms[g];
      inbound.horiz_value = horiz_value;
      inbound.horiz_norm  = horiz_norm;
    end

    dgv_np_chain #(
        .Width($bits(np_control_t)),
        .Hops (ChainHops)
    ) u_control_chain (
        .clk  (clk),
        .rst_n(rst_n),
        .in   (control),
        .out  (control_edge)
    );

    dgv_np_chain #(
        .Width($bits(inbound_t)),
        .Hops (ChainHops)
    ) u_data_chain (
        .clk  (clk),
        .rst_n(rst_n),
        .in   (inbound),
        .out  (inbound_edge)
    );

    // Group 0 takes the north copy's word in the bank slot of the row above
    if (g == 0) begin : g_top
      always_comb begin
        north_in         = '0;
        north_in.bank[0] = copy_word;
      end
    end else begin : g_inner_top
      assign north_in = south_out[g-1];
    end

    if (g == Groups - 1) begin : g_bottom
      assign south_in = '0;
    end else begin : g_inner_bottom
      assign south_in = north_out[g+1];
    end

    dgv_np_group #(
        .Rows(GroupRows)
    ) u_group (
        .clk              (clk),
        .rst_n            (group_rst_n),
        .group_index      (GroupIndexWidth'(g)),
        .control          (control_edge),
        .cost_word        (inbound_edge.cost_word),
        .import_data      (inbound_edge.import_data),
        .terms            (inbound_edge.terms),
        .horiz_value      (inbound_edge.horiz_value),
        .horiz_norm       (inbound_edge.horiz_norm),
        .result_norm_valid(flags_exit.result_norm_valid),
        .sender_msg       (data_exit.sender_msg),
        .sender_norm      (data_exit.sender_norm),
        .drain_norm       (data_exit.drain_norm),
        .exit_word        (data_exit.exit_word),
        .idle             (flags_exit.idle),
        .north_in         (north_in),
        .south_in         (south_in),
        .north_out        (north_out[g]),
        .south_out        (south_out[g])
    );

    dgv_np_chain #(
        .Width($bits(outbound_flags_t)),
        .Hops (ChainHops)
    ) u_flags_return (
        .clk  (clk),
        .rst_n(rst_n),
        .in   (flags_exit),
        .out  (flags_back[g])
    );

    dgv_np_chain #(
        .Width($bits(outbound_t)),
        .Hops (ChainHops)
    ) u_data_return (
        .clk  (clk),
        .rst_n(rst_n),
        .in   (data_exit),
        .out  (data_back[g])
    );

    assign group_idle[g]              = flags_back[g].idle;
    assign flags_result_norm_valid[g] = flags_back[g].result_norm_valid;
  end

  // ---------------------------------------------------------------------------
  // North border copy above group 0, with chains of its own
  // ---------------------------------------------------------------------------
  np_beat_t copy_beat;
  logic     copy_rst_n;

  dgv_np_chain #(
      .Width(1),
      .Hops (ChainHops),
      .Reset(1'b1)
  ) u_copy_reset_chain (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (1'b1),
      .out  (copy_rst_n)
  );

  dgv_np_chain #(
      .Width($bits(np_beat_t)),
      .Hops (ChainHops)
  ) u_copy_chain (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (control.beat),
      .out  (copy_beat)
  );

  dgv_np_north_copy u_north_copy (
      .clk      (clk),
      .rst_n    (copy_rst_n),
      .beat     (copy_beat),
      .top_msg  (north_out[0].msg),
      .copy_word(copy_word)
  );

  // ---------------------------------------------------------------------------
  // Merge of the returning results
  // ---------------------------------------------------------------------------
  // A group returns zeros unless it holds the sender row or the drained row.
  // On a drain beat the exit words carry the drain word, and on a belief beat
  // the beliefs.
  always_comb begin
    sender_msg  = '0;
    sender_norm = '0;
    drain_word  = '0;
    drain_norm  = '0;
    for (int g = 0; g < Groups; g++) begin
      sender_msg |= data_back[g].sender_msg;
      sender_norm |= data_back[g].sender_norm;
      drain_word |= data_back[g].exit_word;
      drain_norm |= data_back[g].drain_norm;
    end
  end

  // Every group runs the same beats, so the flags of group 0 stand for all
  assign result_norm_valid = flags_back[0].result_norm_valid;

  always_comb begin
    belief.belief = '0;
    for (int g = 0; g < Groups; g++) begin
      belief.belief[g*GroupRows+:GroupRows] = data_back[g].exit_word;
    end
  end

endmodule
