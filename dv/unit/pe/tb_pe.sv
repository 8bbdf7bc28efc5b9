// =============================================================================
// tb_pe.sv  Unit testbench of the message array
// =============================================================================

// The testbench plays the node-plane store: it keeps the first-pass values
// that the array writes back and returns them on the second pass, and it
// forwards each zigzag's new norms to the next one. Expected messages, norms
// and beliefs come from the reference model.
module tb_pe;
  import dgv_pkg::*;

  import "DPI-C" function void dgv_dpi_node_update(
    input int disp_range,
    input int slope,
    input int trunc,
    input int descending,
    input int cost[128],
    input int msg[512],
    input int norm[4],
    input int zero_mask,
    output int out_msg[512],
    output int out_norm[4],
    output int total[128]
  );
  import "DPI-C" function int dgv_dpi_recip(input int disp_range);

  localparam int WatchdogCycles = 2_000_000;
  localparam int ModelDisp = 128;
  localparam int Ranges = 5;
  localparam int RangeList[Ranges] = '{16, 17, 64, 127, 128};
  localparam int Kinds = 6;
  localparam int MaxErrorsShown = 20;
  localparam int PeriodLimitExtra = 6;

  // ---------------------------------------------------------------------------
  // Clock, reset and the array
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = ~clk;
  end

  // Monitors sampling at a rising edge read the number of the cycle it ends
  always @(posedge clk) cycle <= cycle + 1;

  dgv_pe_if pe ();
  dgv_belief_if beliefs ();

  // The PEs of all 64 lanes, with the reciprocal and the zigzag fields that
  // the store's core supplies in an engine
  logic [RecipWidth-1:0] lane_recip;

  dgv_recip_rom u_lane_recip (
      .disp_range(pe.disp_range),
      .recip     (lane_recip)
  );

  dgv_np_lanes #(
      .Rows(NumPe)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .first_row        ('0),
      .valid            (pe.valid),
      .first            (pe.first),
      .last             (pe.last),
      .second           (pe.second),
      .descending       (pe.descending),
      .d                (pe.d),
      .disp_range       (pe.disp_range),
      .slope            (pe.slope),
      .trunc            (pe.trunc),
      .recip            (lane_recip),
      .lane_valid       (pe.lane_valid),
      .edge_zero        (pe.edge_zero),
      .cost             (pe.cost),
      .msg              (pe.msg),
      .norm             (pe.norm),
      .out_valid        (pe.out_valid),
      .out_second       (pe.out_second),
      .out_d            (pe.out_d),
      .out_lane_valid   (pe.out_lane_valid),
      .out_msg          (pe.out_msg),
      .norm_valid       (pe.norm_valid),
      .out_norm         (pe.out_norm),
      .belief_valid     (beliefs.valid),
      .belief_first     (beliefs.first),
      .belief_last      (beliefs.last),
      .belief_descending(beliefs.descending),
      .belief_d         (beliefs.d),
      .belief           (beliefs.belief)
  );

  always_ff @(posedge clk) begin
    if (pe.valid && pe.first) begin
      beliefs.info <= pe.info;
    end
  end

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  int    zigzags;
  int    store_delay;
  int    norm_forward;
  int    errors;
  int    clamp_range;
  string clamp_reach;

  initial begin
    if (!$value$plusargs("zigzags=%d", zigzags)) zigzags = 40;
    // Range of the directed norm saturation zigzags, and whether the mean must
    // pass the 16-bit limits (beyond) or only meet them (bound)
    if (!$value$plusargs("norm_clamp=%d", clamp_range)) clamp_range = 0;
    if (!$value$plusargs("norm_reach=%s", clamp_reach)) clamp_reach = "beyond";
    // Cycles from a write-back beat until the store can return the value
    if (!$value$plusargs("store_delay=%d", store_delay)) store_delay = 2 * PeBypassBeats - 2;
    // Cycles from norm_valid until the store presents the new norms (0 or 1)
    if (!$value$plusargs("norm_forward=%d", norm_forward)) norm_forward = 1;
  end

  function automatic void fail(string text);
    if (errors < MaxErrorsShown) $error("%s", text);
    errors++;
  endfunction

  // ---------------------------------------------------------------------------
  // Zigzags and expected results
  // ---------------------------------------------------------------------------
  typedef struct {
    int               range;
    int               slope;
    int               trunc;
    int               descending;
    int               pass_gap;
    int               dependent;
    logic [NumPe-1:0] lanes;
    node_info_t       info;
    int               cost[NumPe][ModelDisp];
    int               msg[NumPe][NumEdges*ModelDisp];
    int               norm[NumPe][NumEdges];
    int               zero[NumPe];
    int               exp_msg[NumPe][NumEdges*ModelDisp];
    int               exp_norm[NumPe][NumEdges];
    int               exp_total[NumPe][ModelDisp];
  } zigzag_t;

  // Two slots by zigzag number: the one being driven and the one before it,
  // whose last outputs may still be on their way
  zigzag_t zz           [2];
  int      zigzag_count;
  int      period_min   [int];

  function automatic int pick_value(int low, int high);
    int choice;
    choice = $urandom_range(0, 9);
    if (choice == 0) return low;
    if (choice == 1) return high;
    return $urandom_range(high - low, 0) + low;
  endfunction

  function automatic int pick_msg(int kind);
    case (kind)
      1:       return 32767;
      2:       return -32768;
      3:       return $urandom_range(0, 400) - 200;
      default: return pick_value(-32768, 32767);
    endcase
  endfunction

  // Input kinds: 0 random, 1 flat texture, 2 maximum cost, 3 messages at
  // +32767, 4 messages at -32768, 5 small values
  task automatic make_zigzag(input bit slot, input int range, input int kind, input int descending);
    zz[slot].range      = range;
    zz[slot].descending = descending;
    zz[slot].slope      = (kind == 1) ? 0 : pick_value(0, 255);
    zz[slot].trunc      = (kind == 2) ? 32767 : pick_value(0, 32767);
    zz[slot].pass_gap   = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 4) : 0;
    zz[slot].dependent  = 0;
    zz[slot].lanes      = ($urandom_range(0, 3) == 0) ? {$urandom, $urandom} : '1;
    zz[slot].info       = node_info_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    for (int lane = 0; lane < NumPe; lane++) begin
      int flat_cost;
      int flat_msg  [NumEdges];
      flat_cost = pick_value(0, 32767);
      zz[slot].zero[lane] = ($urandom_range(0, 2) == 0) ? $urandom_range(0, 15) : 0;
      for (int j = 0; j < NumEdges; j++) begin
        flat_msg[j] = pick_msg(0);
        case (kind)
          3:       zz[slot].norm[lane][j] = ($urandom_range(0, 1) == 1) ? -32768 : pick_msg(0);
          4:       zz[slot].norm[lane][j] = ($urandom_range(0, 1) == 1) ? 32767 : pick_msg(0);
          5:       zz[slot].norm[lane][j] = pick_msg(3);
          default: zz[slot].norm[lane][j] = pick_msg($urandom_range(0, 3));
        endcase
      end
      for (int d = 0; d < ModelDisp; d++) begin
        case (kind)
          1:       zz[slot].cost[lane][d] = flat_cost;
          2:       zz[slot].cost[lane][d] = 32767;
          5:       zz[slot].cost[lane][d] = $urandom_range(0, 255);
          default: zz[slot].cost[lane][d] = pick_value(0, 32767);
        endcase
        for (int j = 0; j < NumEdges; j++) begin
          case (kind)
            1:       zz[slot].msg[lane][j*ModelDisp+d] = flat_msg[j];
            3:       zz[slot].msg[lane][j*ModelDisp+d] = 32767;
            4:       zz[slot].msg[lane][j*ModelDisp+d] = -32768;
            5:       zz[slot].msg[lane][j*ModelDisp+d] = pick_msg(3);
            default: zz[slot].msg[lane][j*ModelDisp+d] = pick_msg($urandom_range(0, 3));
          endcase
        end
      end
    end
  endtask

  // Norm saturation: lanes 0 to 31 have every outgoing message at the limit,
  // lanes 32 to 63 step the message value away from it one lane at a time.
  // All messages of a lane are equal, so the norm is that value times
  // L * RECIP(L) / 2^18, which passes the limit where L * RECIP(L) > 2^18.
  localparam int ClampLanes = NumPe / 2;
  localparam int StepSum = -10923;

  function automatic int pick_zero_mask(int most);
    logic [NumEdges-1:0] mask;
    do begin
      mask = NumEdges'($urandom_range(0, 15));
    end while ($countones(
        mask
    ) > most);
    return int'(mask);
  endfunction

  task automatic make_clamp_zigzag(input bit slot, input int range, input bit low,
                                   input int descending);
    zz[slot].range      = range;
    zz[slot].descending = descending;
    zz[slot].slope      = pick_value(0, 255);
    zz[slot].trunc      = pick_value(0, 32767);
    zz[slot].pass_gap   = 0;
    zz[slot].dependent  = 0;
    zz[slot].lanes      = '1;
    zz[slot].info       = node_info_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    for (int lane = 0; lane < NumPe; lane++) begin
      bit full;
      int step;
      full = (lane < ClampLanes);
      step = lane - ClampLanes;

      // Top: costs and incoming messages at 32767, or cost 32767 - step with
      // every incoming message 0
      if (!low) begin
        zz[slot].zero[lane] = $urandom_range(0, 15);
        for (int j = 0; j < NumEdges; j++) begin
          zz[slot].norm[lane][j] = full ? -int'($urandom_range(0, 32768)) : pick_msg(0);
        end
        for (int d = 0; d < ModelDisp; d++) begin
          zz[slot].cost[lane][d] = full ? 32767 : 32767 - step;
          for (int j = 0; j < NumEdges; j++) begin
            zz[slot].msg[lane][j*ModelDisp+d] = full ? 32767 : zz[slot].norm[lane][j];
          end
        end

        // Bottom: incoming messages at -32768 with at most two zero edges, or
        // every incoming message at StepSum, so that three edges and the cost
        // give step - 32769
      end else begin
        zz[slot].zero[lane] = full ? pick_zero_mask(2) : 0;
        for (int j = 0; j < NumEdges; j++) begin
          zz[slot].norm[lane][j] = full ? int'($urandom_range(0, 32767)) :
              int'($urandom_range(0, 65535 + StepSum)) - 32768 - StepSum;
        end
        for (int d = 0; d < ModelDisp; d++) begin
          zz[slot].cost[lane][d] = full ? 0 : step;
          for (int j = 0; j < NumEdges; j++) begin
            zz[slot].msg[lane][j*ModelDisp+d] = full ? -32768 : zz[slot].norm[lane][j] + StepSum;
          end
        end
      end
    end
  endtask

  // The model's norm before saturation, from its own messages and RECIP(L)
  task automatic check_clamp_reached(input bit slot, input bit low);
    longint recip;
    int     beyond;
    int     at_limit;
    int     limit;
    recip    = longint'(dgv_dpi_recip(zz[slot].range));
    limit    = low ? -32768 : 32767;
    beyond   = 0;
    at_limit = 0;
    for (int lane = 0; lane < NumPe; lane++) begin
      for (int j = 0; j < NumEdges; j++) begin
        longint sum;
        longint mean;
        int     clamped;
        sum = 0;
        for (int d = 0; d < zz[slot].range; d++) begin
          sum += longint'(zz[slot].exp_msg[lane][j*ModelDisp+d]);
        end
        mean    = (sum * recip) >>> 18;
        clamped = (mean > 32767) ? 32767 : (mean < -32768) ? -32768 : int'(mean);
        if (clamped != zz[slot].exp_norm[lane][j]) begin
          fail($sformatf(
               "lane %0d edge %0d: model norm %0d, mean of its messages %0d",
               lane,
               j,
               zz[slot].exp_norm[lane][j],
               mean
               ));
        end
        if (low ? mean < -32768 : mean > 32767) beyond++;
        if (mean == longint'(limit)) at_limit++;
      end
    end
    $display("L = %0d, %s, %s: %0d lane edges beyond %0d, %0d at it", zz[slot].range,
             low ? "bottom" : "top", (zz[slot].descending != 0) ? "descending" : "ascending",
             beyond, limit, at_limit);
    if (clamp_reach == "beyond" && beyond < ClampLanes) begin
      fail($sformatf(
           "norm clamp at %0d reached in %0d lane edges, expected %0d or more",
           limit,
           beyond,
           ClampLanes
           ));
    end
    if (clamp_reach == "bound" && (beyond != 0 || at_limit < ClampLanes)) begin
      fail($sformatf(
           "norm at %0d in %0d lane edges and beyond it in %0d, expected %0d and 0",
           limit,
           at_limit,
           beyond,
           ClampLanes
           ));
    end
  endtask

  task automatic compute_expected(input bit slot);
    for (int lane = 0; lane < NumPe; lane++) begin
      dgv_dpi_node_update(zz[slot].range, zz[slot].slope, zz[slot].trunc, zz[slot].descending,
                          zz[slot].cost[lane], zz[slot].msg[lane], zz[slot].norm[lane],
                          zz[slot].zero[lane], zz[slot].exp_msg[lane], zz[slot].exp_norm[lane],
                          zz[slot].exp_total[lane]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Store model
  // ---------------------------------------------------------------------------
  // Write-back values of the current zigzag by lane, edge and d, with the
  // cycle in which each d was written
  logic [ MsgWidth-1:0]                              stored      [    NumPe] [NumEdges] [ModelDisp];
  int                                                stored_at   [ModelDisp];
  logic [NormWidth-1:0]                              last_norm   [    NumPe] [NumEdges];
  int                                                norms_seen;
  logic                                              forward_now;
  logic [    NumPe-1:0][NumEdges-1:0][NormWidth-1:0] driven_norm;

  // With norm_forward = 0 the new norms go straight from out_norm to the port
  assign pe.norm = forward_now ? pe.out_norm : driven_norm;

  // The new norms of the zigzag before, as the store would forward them
  task automatic take_norms(input bit slot);
    for (int lane = 0; lane < NumPe; lane++) begin
      for (int j = 0; j < NumEdges; j++) begin
        zz[slot].norm[lane][j] = int'($signed(last_norm[lane][j]));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  // The driver sits at the falling edge of the cycle it drives next
  typedef struct {
    int cycle;
    int d;
    int second;
    int first;
    int last;
    bit slot;
  } beat_t;

  beat_t msg_beats_due   [$];
  beat_t belief_beats_due[$];
  int    last_beat_cycle;
  int    first_cycle;
  int    previous_first;
  int    previous_gap;

  task automatic drive_idle();
    pe.valid      <= 1'b0;
    pe.first      <= 1'b0;
    pe.last       <= 1'b0;
    pe.second     <= 1'($urandom);
    pe.lane_valid <= {$urandom, $urandom};
    pe.d          <= 7'($urandom);
    forward_now   <= 1'b0;
    @(negedge clk);
  endtask

  function automatic int beat_d(int range, int descending, int index);
    return (descending != 0) ? range - 1 - index : index;
  endfunction

  task automatic drive_zigzag(input bit slot);
    for (int d = 0; d < ModelDisp; d++) stored_at[d] = cycle + 1_000_000;

    // First pass, with the fields that are only valid with first scrambled
    // on the other beats
    for (int index = 0; index < zz[slot].range; index++) begin
      int d;
      d = beat_d(zz[slot].range, zz[slot].descending, index);
      pe.valid      <= 1'b1;
      pe.first      <= (index == 0);
      pe.last       <= 1'b0;
      pe.second     <= 1'b0;
      pe.descending <= zz[slot].descending[0];
      pe.d          <= 7'(d);
      pe.lane_valid <= zz[slot].lanes;
      if (index == 0) begin
        pe.disp_range <= 8'(zz[slot].range);
        pe.slope      <= 8'(zz[slot].slope);
        pe.trunc      <= 15'(zz[slot].trunc);
        pe.info       <= zz[slot].info;
        forward_now   <= (zz[slot].dependent != 0) && norm_forward == 0;
        first_cycle = cycle;
      end else begin
        pe.disp_range <= 8'($urandom);
        pe.slope      <= 8'($urandom);
        pe.trunc      <= 15'($urandom);
        pe.info       <= node_info_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
        forward_now   <= 1'b0;
      end
      for (int lane = 0; lane < NumPe; lane++) begin
        pe.cost[lane]      <= 16'(zz[slot].cost[lane][d]);
        pe.edge_zero[lane] <= (index == 0) ? 4'(zz[slot].zero[lane]) : 4'($urandom);
        for (int j = 0; j < NumEdges; j++) begin
          pe.msg[lane][j]      <= 16'(zz[slot].msg[lane][j*ModelDisp+d]);
          driven_norm[lane][j] <= (index == 0) ? 16'(zz[slot].norm[lane][j]) : 16'($urandom);
        end
      end
      msg_beats_due.push_back('{cycle, d, 0, int'(index == 0), 0, slot});
      belief_beats_due.push_back('{cycle, d, 0, int'(index == 0), int'(index == zz[slot].range - 1),
                                 slot});
      @(negedge clk);

      // Norms forwarded in the first beat's cycle are known only after it
      if (index == 0) begin
        if (zz[slot].dependent != 0 && norm_forward == 0) take_norms(slot);
        compute_expected(slot);
      end
    end

    for (int gap = 0; gap < zz[slot].pass_gap; gap++) drive_idle();

    // Second pass in the opposite direction, from the stored write-back
    for (int index = 0; index < zz[slot].range; index++) begin
      int d;
      d = beat_d(zz[slot].range, 1 - zz[slot].descending, index);
      pe.valid      <= 1'b1;
      pe.first      <= 1'b0;
      pe.last       <= (index == zz[slot].range - 1);
      pe.second     <= 1'b1;
      pe.d          <= 7'(d);
      pe.lane_valid <= zz[slot].lanes;
      pe.disp_range <= 8'($urandom);
      forward_now   <= 1'b0;
      if (index >= PeBypassBeats && cycle - stored_at[d] < store_delay) begin
        fail($sformatf(
             "second-pass beat %0d (d %0d) in cycle %0d needs a value written in cycle %0d",
             index,
             d,
             cycle,
             stored_at[d]
             ));
      end
      for (int lane = 0; lane < NumPe; lane++) begin
        pe.cost[lane] <= 16'($urandom);
        for (int j = 0; j < NumEdges; j++) begin
          // The array must ignore the message port on its bypass beats
          pe.msg[lane][j] <= (index < PeBypassBeats) ? 16'($urandom) : stored[lane][j][d];
        end
      end
      msg_beats_due.push_back('{cycle, d, 1, 0, int'(index == zz[slot].range - 1), slot});
      if (index == zz[slot].range - 1) last_beat_cycle = cycle;
      @(negedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  int msg_beats;
  int belief_beats;

  initial
    forever begin
      @(posedge clk);
      if (rst_n && pe.out_valid) begin
        beat_t beat;
        if (msg_beats_due.size() == 0) begin
          fail($sformatf("message beat without an in-beat in cycle %0d", cycle));
        end else begin
          beat = msg_beats_due.pop_front();
          if (cycle != beat.cycle + PeMsgLatency || pe.out_d != 7'(beat.d)
            || pe.out_second != beat.second[0] || pe.out_lane_valid != zz[beat.slot].lanes) begin
            fail($sformatf(
                 "message beat d %0d second %0b in cycle %0d, expected d %0d second %0d from cycle %0d",
                 pe.out_d,
                 pe.out_second,
                 cycle,
                 beat.d,
                 beat.second,
                 beat.cycle
                 ));
          end
          for (int lane = 0; lane < NumPe; lane++) begin
            for (int j = 0; j < NumEdges; j++) begin
              if (beat.second == 0) begin
                stored[lane][j][beat.d] = pe.out_msg[lane][j];
              end else if (zz[beat.slot].lanes[lane] && pe.out_msg[lane][j]
                         !== 16'(zz[beat.slot].exp_msg[lane][j*ModelDisp+beat.d])) begin
                fail($sformatf(
                     "lane %0d edge %0d d %0d: message %0d, expected %0d",
                     lane,
                     j,
                     beat.d,
                     $signed(
                         pe.out_msg[lane][j]
                     ),
                     zz[beat.slot].exp_msg[lane][j*ModelDisp+beat.d]
                     ));
              end
            end
          end
          if (beat.second == 0) stored_at[beat.d] = cycle;
          msg_beats++;
        end
      end
    end

  initial
    forever begin
      @(posedge clk);
      if (rst_n && beliefs.valid) begin
        beat_t beat;
        if (belief_beats_due.size() == 0) begin
          fail($sformatf("belief beat without an in-beat in cycle %0d", cycle));
        end else begin
          beat = belief_beats_due.pop_front();
          if (cycle != beat.cycle + PeBeliefLatency || beliefs.d != 7'(beat.d)
            || beliefs.first != beat.first[0] || beliefs.last != beat.last[0]
            || beliefs.descending != zz[beat.slot].descending[0]) begin
            fail($sformatf(
                 "belief beat d %0d first %0b last %0b in cycle %0d, expected d %0d from cycle %0d",
                 beliefs.d,
                 beliefs.first,
                 beliefs.last,
                 cycle,
                 beat.d,
                 beat.cycle
                 ));
          end
          if (beat.first != 0 && beliefs.info !== zz[beat.slot].info) begin
            fail("belief info differs from the zigzag's");
          end
          for (int lane = 0; lane < NumPe; lane++) begin
            if (zz[beat.slot].lanes[lane]
              && beliefs.belief[lane] !== 16'(zz[beat.slot].exp_total[lane][beat.d])) begin
              fail($sformatf(
                   "lane %0d d %0d: belief %0d, expected %0d",
                   lane,
                   beat.d,
                   $signed(
                       beliefs.belief[lane]
                   ),
                   zz[beat.slot].exp_total[lane][beat.d]
                   ));
            end
          end
          belief_beats++;
        end
      end
    end

  initial
    forever begin
      @(posedge clk);
      if (rst_n && pe.norm_valid) begin
        bit slot;
        slot = norms_seen[0];
        if (cycle != last_beat_cycle + PeNormLatency) begin
          fail($sformatf("norm_valid in cycle %0d, last beat in cycle %0d", cycle, last_beat_cycle
               ));
        end
        for (int lane = 0; lane < NumPe; lane++) begin
          for (int j = 0; j < NumEdges; j++) begin
            last_norm[lane][j] = pe.out_norm[lane][j];
            if (zz[slot].lanes[lane] && pe.out_norm[lane][j] !== 16'(zz[slot].exp_norm[lane][j])) begin
              fail($sformatf(
                   "lane %0d edge %0d: norm %0d, expected %0d",
                   lane,
                   j,
                   $signed(
                       pe.out_norm[lane][j]
                   ),
                   zz[slot].exp_norm[lane][j]
                   ));
            end
          end
        end
        norms_seen++;
      end
    end

  // ---------------------------------------------------------------------------
  // Reciprocal table
  // ---------------------------------------------------------------------------
  logic [DispCntWidth-1:0] rom_range;
  logic [  RecipWidth-1:0] rom_recip;

  dgv_recip_rom u_recip_rom (
      .disp_range(rom_range),
      .recip     (rom_recip)
  );

  task automatic check_recip_table();
    for (int range = 0; range < 256; range++) begin
      int expected;
      rom_range = 8'(range);
      #1ps;
      expected = (range >= MinDisp && range <= MaxDisp) ? dgv_dpi_recip(range) : 0;
      if (int'(rom_recip) != expected) begin
        fail($sformatf("RECIP[%0d] = %0d, expected %0d", range, rom_recip, expected));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  // A dependent zigzag takes the norms of the one before it. Every zigzag
  // starts extra_gap cycles after the earliest cycle the array allows.
  task automatic run_zigzag(input bit slot, input int dependent, input int extra_gap);
    int start;
    zz[slot].dependent = dependent;
    if (dependent != 0 && norm_forward != 0) take_norms(slot);

    start = last_beat_cycle + PeNormLatency + norm_forward - PeNormSkew + extra_gap;
    while (cycle < start) drive_idle();
    if (dependent != 0 && norm_forward == 1 && norms_seen != zigzag_count) begin
      fail($sformatf("norms of the previous zigzag not out by cycle %0d", cycle));
    end

    drive_zigzag(slot);
    if (dependent != 0 && extra_gap == 0 && zigzag_count > 0) begin
      int period;
      period = first_cycle - previous_first;
      if (previous_gap == 0 && (!period_min.exists(
              zz[!slot].range
          ) || period < period_min[zz[!slot].range])) begin
        period_min[zz[!slot].range] = period;
      end
      if (period != 2 * zz[!slot].range + previous_gap + PeNormLatency - PeNormSkew - 1
          + norm_forward) begin
        fail($sformatf(
             "period %0d after a zigzag of L = %0d does not match the formula",
             period,
             zz[!slot].range
             ));
      end
    end
    previous_first = first_cycle;
    previous_gap   = zz[slot].pass_gap;
    zigzag_count++;
  endtask

  bit slot;

  initial begin
    errors          = 0;
    cycle           = 0;
    norms_seen      = 0;
    zigzag_count    = 0;
    last_beat_cycle = -100;
    forward_now     = 1'b0;
    driven_norm     = '0;
    for (int lane = 0; lane < NumPe; lane++) begin
      for (int j = 0; j < NumEdges; j++) last_norm[lane][j] = '0;
    end
    rst_n = 1'b0;
    @(negedge clk);
    repeat (4) drive_idle();
    rst_n = 1'b1;

    check_recip_table();

    // Directed zigzags at every range, both directions and every input kind;
    // the ranges of a chain change between zigzags
    if (clamp_range == 0) begin
      for (int r = 0; r < Ranges; r++) begin
        for (int kind = 0; kind < Kinds; kind++) begin
          for (int descending = 0; descending <= 1; descending++) begin
            slot = zigzag_count[0];
            make_zigzag(slot, RangeList[r], kind, descending);
            run_zigzag(slot, int'(kind > 0), 0);
          end
        end
      end
    end

    // Norm saturation at both limits, each followed by a zigzag that takes the
    // saturated norms
    if (clamp_range != 0) begin
      if (clamp_range < MinDisp || clamp_range > MaxDisp) begin
        $fatal(1, "norm_clamp=%0d outside the ranges", clamp_range);
      end
      for (int low = 0; low <= 1; low++) begin
        for (int descending = 0; descending <= 1; descending++) begin
          slot = zigzag_count[0];
          make_clamp_zigzag(slot, clamp_range, 1'(low), descending);
          run_zigzag(slot, 0, 0);
          check_clamp_reached(slot, 1'(low));
          slot = zigzag_count[0];
          make_zigzag(slot, clamp_range, 0, 1 - descending);
          run_zigzag(slot, 1, 0);
        end
      end
    end

    // Random chains, with gaps
    for (int n = 0; n < zigzags; n++) begin
      slot = zigzag_count[0];
      make_zigzag(slot, ($urandom_range(0, 1) == 1) ? RangeList[$urandom_range(0, Ranges-1
                  )] : $urandom_range(MinDisp, MaxDisp), ($urandom_range(0, 3
                  ) == 0) ? $urandom_range(1, Kinds - 1) : 0, $urandom_range(0, 1));
      run_zigzag(slot, int'($urandom_range(0, 3) != 0), ($urandom_range(0, 3
                 ) == 0) ? $urandom_range(0, 5) : 0);
    end

    repeat (20) drive_idle();

    // The store presents the new norms one cycle after norm_valid, so with
    // norm_forward = 1 the period is the one a tile runs at
    foreach (period_min[range]) begin
      $display(
          "minimum zigzag period at L = %0d: %0d cycles (2L + %0d), norms presented %0d cycles after norm_valid",
          range, period_min[range], period_min[range] - 2 * range, norm_forward);
      if (norm_forward == 1 && period_min[range] > 2 * range + PeriodLimitExtra) begin
        fail($sformatf(
             "zigzag period %0d at L = %0d above 2L + %0d",
             period_min[range],
             range,
             PeriodLimitExtra
             ));
      end
    end
    $display("%0d zigzags, %0d message beats, %0d belief beats, %0d norm sets", zigzag_count,
             msg_beats, belief_beats, norms_seen);
    if (msg_beats_due.size() != 0 || belief_beats_due.size() != 0 || norms_seen != zigzag_count) begin
      fail("outputs missing at the end");
    end
    if (errors != 0) begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", WatchdogCycles);
  end

endmodule
