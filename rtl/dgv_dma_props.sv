// =============================================================================
// dgv_dma_props.sv  Boundary-read hazard seen on the memory port
// =============================================================================

// The rule is stated on the AXI4 port alone, so it holds for the read and
// write DMAs together whatever their hazard interface does.
module dgv_dma_props
  import dgv_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    awvalid,
    input logic                    awready,
    input addr_t                   awaddr,
    input logic  [AxiLenWidth-1:0] awlen,
    input logic                    bvalid,
    input logic                    bready,
    input logic                    arvalid,
    input addr_t                   araddr,
    input logic  [AxiLenWidth-1:0] arlen
);

  localparam int PageShift = 12;
  localparam int BeatShift = $clog2(BeatBytes);
  localparam int PageWidth = AddrWidth - PageShift;
  localparam int BeatIndexWidth = PageShift - BeatShift;
  localparam int OpenWidth = $clog2(MaxWritesInFlight + 2);

  typedef struct packed {
    logic [PageWidth-1:0]    page;
    logic [BeatIndexWidth:0] first;
    logic [BeatIndexWidth:0] last;
  } range_t;

  function automatic range_t burst_range(logic [AddrWidth-1:BeatShift] beat,
                                         logic [AxiLenWidth-1:0] len);
    range_t range;
    range.page  = beat[AddrWidth-1:PageShift];
    range.first = {1'b0, beat[PageShift-1:BeatShift]};
    range.last  = range.first + (BeatIndexWidth + 1)'(len);
    return range;
  endfunction

  function automatic logic overlap(range_t a, range_t b);
    return (a.page == b.page) && (a.first <= b.last) && (b.first <= a.last);
  endfunction

  // Attempts start once every sampled value is from out of reset
  logic settled;
  logic checking;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  assign checking = rst_n && settled;

  // ---------------------------------------------------------------------------
  // Writes in flight
  // ---------------------------------------------------------------------------
  // A write is in flight from its AW valid to its B. Every write uses AWID 0,
  // so responses come in AW order and the one tracked write is found by
  // counting the responses ahead of it.
`ifdef FORMAL
  (* anyseq *) logic pick;
`else
  logic pick;

  assign pick = 1'b1;
`endif

  range_t aw_range;
  range_t ar_range;
  logic aw_taken;
  logic b_taken;
  logic aw_waiting;
  logic aw_new;
  logic tracking;
  range_t tracked;
  logic answered;
  range_t answered_range;

  // Counts are signed, so that a response with no write open shows as -1
  logic signed [OpenWidth:0] writes_open;
  logic signed [OpenWidth:0] ahead;

  // Bursts are 16-byte aligned, which the DMA checkers assert
  assign aw_range = burst_range(awaddr[AddrWidth-1:BeatShift], awlen);
  assign ar_range = burst_range(araddr[AddrWidth-1:BeatShift], arlen);
  assign aw_taken = awvalid && awready;
  assign b_taken  = bvalid && bready;
  assign aw_new   = awvalid && !aw_waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_waiting  <= 1'b0;
      writes_open <= '0;
      tracking    <= 1'b0;
      answered    <= 1'b0;
    end else begin
      aw_waiting  <= awvalid && !awready;
      writes_open <= writes_open + (OpenWidth + 1)'(aw_taken) - (OpenWidth + 1)'(b_taken);
      if (tracking && b_taken && (ahead == '0)) begin
        tracking       <= 1'b0;
        answered       <= 1'b1;
        answered_range <= tracked;
      end else if (!tracking && aw_new && pick) begin
        tracking <= 1'b1;
        tracked  <= aw_range;
        ahead    <= writes_open - (OpenWidth + 1)'(b_taken);
      end else if (tracking && b_taken) begin
        ahead <= ahead - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reads against writes in flight
  // ---------------------------------------------------------------------------
  a_read_beside_write :
  assert property (@(posedge clk) disable iff (!checking) awvalid && arvalid -> !overlap(
      aw_range, ar_range
  ))
  else $error("AR at %h up beside an overlapping AW at %h", araddr, awaddr);

  a_read_after_response :
  assert property (@(posedge clk) disable iff (!checking) tracking && arvalid -> !overlap(
      tracked, ar_range
  ))
  else $error("AR at %h issued before the B response of an overlapping write", araddr);

  a_tracked_open :
  assert property (@(posedge clk) disable iff (!checking)
      tracking -> !ahead[OpenWidth] && ahead <= writes_open)
  else $error("tracked write lost, %0d responses ahead and %0d writes open", ahead, writes_open);

  c_read_after_response :
  cover property (@(posedge clk) disable iff (!checking) answered && arvalid && overlap(
      answered_range, ar_range
  ));

`ifndef FORMAL
  // Every write in flight, in AW order
  range_t in_flight[$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight.delete();
    end else begin
      if (arvalid) begin
        foreach (in_flight[index]) begin
          a_read_over_flight :
          assert (!overlap(in_flight[index], ar_range))
          else
            $error(
                "AR at %h len %0d issued while an overlapping write is in flight", araddr, arlen
            );
        end
      end
      if (b_taken && in_flight.size() > 0) begin
        void'(in_flight.pop_front());
      end
      if (aw_taken) begin
        in_flight.push_back(aw_range);
      end
    end
  end
`endif

endmodule
