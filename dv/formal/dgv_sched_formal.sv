// =============================================================================
// dgv_sched_formal.sv  Proof harness of the tile and level scheduler
// =============================================================================

module dgv_sched_formal
  import dgv_pkg::*;
#(
    parameter int    AcceptCycles = 1,
    parameter int    TileCycles   = 2,
    parameter int    PostCycles   = 2,
    parameter algo_e Algorithm    = AlgoHierarchical,
    parameter bit    Faults       = 1'b0,
    parameter bit    FixedTiming  = 1'b0,
    parameter bit    BackToBack   = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Register block
    input logic job_start_valid,
    input logic job_abort,

    // Engines, post units and DMAs
    input logic [NumEngines-1:0] engine_cmd_ready,
    input logic [NumEngines-1:0] engine_done,
    input logic [           1:0] post_start_ready,
    input logic [           1:0] post_done,
    input logic                  rd_error,
    input logic                  rd_idle,
    input logic                  wr_error,
    input logic                  wr_idle
);

  // ---------------------------------------------------------------------------
  // Job
  // ---------------------------------------------------------------------------
  // A hierarchical job of two levels with two outer iterations each, 48x100
  // pixels in tiles 32 and 16 wide with an overlap of 4. Level 1 is 24x50 in
  // two tiles side by side, and level 0 has 2x2 tiles. A tile-based job takes
  // level 0 alone, and a block-based job one iteration of it. With Faults set,
  // read and write errors and aborts may end any job.
  job_desc_t desc;
  algo_e     algorithm;

  assign algorithm = Algorithm;

  always_comb begin
    desc               = '0;
    desc.job_id        = 16'h5A5A;
    desc.width         = XWidth'(48);
    desc.height        = YWidth'(100);
    desc.algorithm     = algorithm;
    desc.levels        = LevelWidth'(2);
    desc.disp_range    = DispCntWidth'(16);
    desc.iterations    = IterWidth'(4);
    desc.outer[0]      = OuterWidth'(2);
    desc.outer[1]      = OuterWidth'(2);
    desc.tile_width[0] = XWidth'(32);
    desc.tile_width[1] = XWidth'(16);
    desc.overlap       = OverlapWidth'(4);
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic                                       job_start_ready;
  logic                                       job_done_valid;
  status_e                                    job_done_status;
  logic      [CountWidth-1:0]                 job_done_cycles;
  logic      [CountWidth-1:0]                 job_done_updates;
  logic      [NumEngines-1:0]                 engine_cmd_valid;
  tile_cmd_t [NumEngines-1:0]                 engine_cmd;
  job_desc_t [NumEngines-1:0]                 engine_desc;
  logic      [NumEngines-1:0]                 engine_flush;
  logic      [NumEngines-1:0]                 engine_idle;
  logic      [NumEngines-1:0][CountWidth-1:0] engine_updates;
  logic      [           1:0]                 post_start_valid;
  job_desc_t [           1:0]                 post_desc;
  addr_t     [           1:0]                 post_raw_base;
  logic      [           1:0]                 post_flush;
  logic      [           1:0]                 post_idle;
  logic                                       rd_stop;
  logic                                       rd_flush;
  logic                                       wr_stop;
  logic                                       wr_flush;

  assign engine_updates = '0;

  dgv_sched_flat u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_start_valid (job_start_valid),
      .job_start_ready (job_start_ready),
      .job_desc        (desc),
      .job_done_valid  (job_done_valid),
      .job_done_status (job_done_status),
      .job_done_cycles (job_done_cycles),
      .job_done_updates(job_done_updates),
      .job_abort       (job_abort),
      .engine_cmd_valid(engine_cmd_valid),
      .engine_cmd_ready(engine_cmd_ready),
      .engine_cmd      (engine_cmd),
      .engine_desc     (engine_desc),
      .engine_done     (engine_done),
      .engine_updates  (engine_updates),
      .engine_flush    (engine_flush),
      .engine_idle     (engine_idle),
      .post_start_valid(post_start_valid),
      .post_start_ready(post_start_ready),
      .post_desc       (post_desc),
      .post_raw_base   (post_raw_base),
      .post_done       (post_done),
      .post_flush      (post_flush),
      .post_idle       (post_idle),
      .rd_stop         (rd_stop),
      .rd_flush        (rd_flush),
      .rd_error        (rd_error),
      .rd_idle         (rd_idle),
      .wr_stop         (wr_stop),
      .wr_flush        (wr_flush),
      .wr_error        (wr_error),
      .wr_idle         (wr_idle)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  logic first_cycle = 1'b1;
  logic running;
  logic start_waiting;
  logic abort_q;

  always_ff @(posedge clk) begin
    first_cycle   <= 1'b0;
    abort_q       <= rst_n && job_abort;
    start_waiting <= rst_n && job_start_valid && !job_start_ready;
    if (!rst_n) begin
      running <= 1'b0;
    end else if (job_start_valid && job_start_ready) begin
      running <= 1'b1;
    end else if (job_done_valid) begin
      running <= 1'b0;
    end
  end

  // The register block holds start and the shadow set until they are taken,
  // and an abort until the job ends. Under fixed timing, or with BackToBack
  // set, jobs follow each other from the first cycle after reset, so that the
  // first job lies wholly inside a bounded proof.
  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    if (start_waiting || ((FixedTiming || BackToBack) && rst_n)) begin
      assume (job_start_valid);
    end
    if (running && abort_q && !job_done_valid) begin
      assume (job_abort);
    end
    if (job_abort) begin
      assume (running);
    end
    if (!running || !Faults) begin
      assume (!rd_error && !wr_error && !job_abort);
    end
  end

  // Each engine takes a command within AcceptCycles and finishes its tiles in
  // order, each within TileCycles of the one before. A flush empties it. With
  // FixedTiming set, a command is taken at once and each tile takes exactly
  // TileCycles.
  for (genvar index = 0; index < NumEngines; index++) begin : g_engine
    logic [1:0] in_flight;
    logic [2:0] waited;
    logic [2:0] age;
    logic       accept;

    assign accept             = engine_cmd_valid[index] && engine_cmd_ready[index];
    assign engine_idle[index] = (in_flight == '0);

    always_ff @(posedge clk) begin
      if (!rst_n || engine_flush[index]) begin
        in_flight <= '0;
        waited    <= '0;
        age       <= '0;
      end else begin
        in_flight <= in_flight + 2'(accept) - 2'(engine_done[index]);
        waited    <= (engine_cmd_valid[index] && !accept) ? waited + 1'b1 : '0;
        age       <= (in_flight == '0 || engine_done[index]) ? '0 : age + 1'b1;
      end
    end

    always_comb begin
      if (engine_done[index]) begin
        assume (in_flight != '0 && !engine_flush[index]);
      end
      if (32'(waited) >= AcceptCycles) begin
        assume (engine_cmd_ready[index]);
      end
      if (in_flight != '0 && 32'(age) >= TileCycles - 1 && !engine_flush[index]) begin
        assume (engine_done[index]);
      end
      if (FixedTiming) begin
        assume (engine_cmd_ready[index]);
        if (32'(age) < TileCycles - 1) begin
          assume (!engine_done[index]);
        end
      end
    end
  end

  // Each post unit takes its start at once and is done within PostCycles
  for (genvar index = 0; index < 2; index++) begin : g_post
    logic       busy;
    logic [2:0] age;

    assign post_idle[index] = !busy;

    always_ff @(posedge clk) begin
      if (!rst_n || post_flush[index]) begin
        busy <= 1'b0;
        age  <= '0;
      end else if (post_start_valid[index] && post_start_ready[index]) begin
        busy <= 1'b1;
        age  <= '0;
      end else if (post_done[index]) begin
        busy <= 1'b0;
      end else if (busy) begin
        age <= age + 1'b1;
      end
    end

    always_comb begin
      assume (post_start_ready[index]);
      if (post_done[index]) begin
        assume (busy && !post_flush[index]);
      end
      if (busy && 32'(age) >= PostCycles - 1 && !post_flush[index]) begin
        assume (post_done[index]);
      end
    end
  end

  // The DMAs are idle once the engines and post units are
  always_comb begin
    if (engine_idle == '1 && post_idle == '1) begin
      assume (rd_idle && wr_idle);
    end
  end

  // ---------------------------------------------------------------------------
  // Job length
  // ---------------------------------------------------------------------------
  // A job of N tiles ends within S + N * (AcceptCycles + TileCycles) + E
  // cycles of its start. S is the checker's limit on cycles with both engines
  // empty, and E covers the finish, the post-pass and the drain.
  localparam int EndCycles = 6 + PostCycles;

  logic [ 4:0] tiles;
  logic [ 7:0] job_cycles;
  logic [31:0] job_limit;

  always_comb begin
    unique case (algorithm)
      AlgoBlock: tiles = 5'd4;
      AlgoTile:  tiles = 5'd8;
      default:   tiles = 5'd12;
    endcase
  end

  localparam int WaitCycles = FixedTiming ? 0 : AcceptCycles;

  assign job_limit = u_sched.u_sched.u_sched_props.stall_limit
      + 32'(tiles) * (WaitCycles + TileCycles) + EndCycles;

  always_ff @(posedge clk) begin
    if (!rst_n || !running) begin
      job_cycles <= '0;
    end else if (job_cycles != '1) begin
      job_cycles <= job_cycles + 1'b1;
    end
  end

  always_comb begin
    if (rst_n && !first_cycle) begin
      a_job_length : assert (32'(job_cycles) <= job_limit);
    end
  end

endmodule
