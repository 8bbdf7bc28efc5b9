==================================================
Dungarvan-SDE Stereo Depth Engine: Known Issues
==================================================

1 Open issues
=============

Each open issue, missed target and feature not yet built is listed below with its reason. Tests named in
dv/tests/known_fail.list run in every test run and are reported, and each has a line here. No test is listed
there at present.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - issue
     - reason
   * - The message array's layout stops at global routing.
     - Two attempts (make pnr UNIT=dgv_msg_array_flat), each with the 64 dgv_pe layouts as hard blocks of
       54.6 µm on an 8 by 8 grid in a 560 µm die with 12.9 µm channels. In the first, 4,544 block pins lay off
       the routing tracks (DRT-0073). In the second the blocks sat on the tracks, but the overflow rose from
       2,899 to 23,101 after design repair, up to 148 % of capacity in the middle horizontal channel beside
       the left and right edges (GRT-0232). The array's netlist after clock tree synthesis was proved equal to
       its RTL with the PEs as black boxes, but no routed netlist exists for make equiv. Wider channels or a
       larger die are the next step. The array's own logic (beat decode, dgv_recip_rom) is therefore in no
       routed unit.
   * - The node-plane store's layout stops at global routing.
     - Two attempts (make pnr UNIT=dgv_nodeplane_flat). The first, at 40 % utilization, was stopped in hold
       repair after clock tree synthesis (32,347 hold misses, worst −1,007 ps). The second, at 55 % with the
       clock port at the middle of an edge and M5 blocked over the macro pin columns, ended global routing
       with 110,565 tracks of overflow, 91,577 of them on M6, over 12 % of the die (GRT-0116). The 438
       register files block M1 to M4, which leaves M6 as the only horizontal layer over them. The common
       pin-edge alignment and strap keep-out that routed the cost channel, post-filter and upsampler came
       too late for these attempts.
   * - The large units miss hold at their inputs by 0.7 to 0.9 ns after clock tree synthesis.
     - syn/dgv_top.sdc times every port against an ideal clock (500 ps maximum and 50 ps minimum delay),
       while the store's clock tree takes 439 to 813 ps and the array's 472 to 973 ps. The store showed
       21,286 hold misses after clock tree synthesis (worst −714 ps) and the array −910 ps of hold and
       −733 ps of setup. Unit ports would have to be timed against a virtual clock that follows the unit's
       tree. The units that met have trees short enough that the ideal port timing holds.
   * - dgv_engine and dgv_top have not been laid out.
     - dgv_engine's own logic (unit command queues, the read and write request multiplexers, the write-order
       FIFO and completion counters) is 6,297 cells, 1,730 of them registers and 912 µm², measured with its
       six units as black boxes (make synth TOP=dgv_engine SYNTH_BLOCKS="dgv_cost dgv_pyramid dgv_nodeplane
       dgv_boundary dgv_msg_array dgv_select"). Its layout would place the cost channel,
       pyramid, store, boundary unit, message array and selection as hard blocks around that logic, and
       dgv_top, which has no logic of its own, would be a floorplan of the register block, scheduler, both
       DMAs, two engines, post-filter and upsampler. Neither can be built while the store and the array do
       not route.
   * - Hold slack at the fast corner is 10 to 27 ps in every routed unit.
     - make pnr-table. No unit misses, but the margin is thin.
   * - The whole design misses 400 MHz in the layout estimate of synthesis by 2 ps, and by 94 ps before
       buffering.
     - make synth (2,271,599 cells, 433,602 flops, 639,187 µm², 1,164 macros) on the RTL of this release. The
       estimate's worst path runs from a descriptor bit of the register block's shadow set through one
       inverter into the descriptor port of an engine, which synthesis keeps as a hierarchy. The estimate
       splits that flop-to-flop path at the port, and the engine's side of it has 150 ps to spare; the same
       path had +1 ps in the release before. Before buffering, 44 endpoints miss, in the boundary unit's
       layout divider (fan-out 33 from level_q, −94 ps), the pyramid's weigh_beat (fan-out 81 from in_beat)
       and selection's layout multiplier. Selection's slot tracker, the worst path of the release before
       (−80 ps), is no longer among the 200 worst endpoints. No layout of the whole design has been made, so
       the estimate is the only whole-design figure.
   * - The cost channel misses its rate at L = 16 on levels 1 and 2.
     - It takes 2.15 and 2.34 cycles per level-0 row against ceil(L / 8) = 2, because narrow coarse tiles
       each need a fresh fill bound by read latency (cost_rate_l16). At T = 32 it costs no utilization
       (cost waits 0.07 %, 87.30 % in top_util_hier_l16_t32). At T = 4 the cost channel is slower than the
       PEs even at its nominal rate, and the hierarchical job reaches 49.12 % (top_util_hier_l16_t4). A
       second attempt let a tile take over the chunks it shared with the tile before it (2.00 cycles at
       every level, 56.84 % at T = 4), but a block-based job at L = 16, T = 4 with an overlap of 10
       (top_block_overlap) then stopped making progress, and the change was withdrawn.
   * - Cost pixel buffers use 0.7 Mbit and 96 macros per channel.
     - The budget was about 0.6 Mbit.
   * - A held boundary read also holds the later image reads of its own engine.
     - The cost channel and the boundary unit of an engine share one read DMA client. Other engines and the
       post units are not held (rdma_random). A tile's boundary reads start only after its release, when
       every write that they read has its response, so a hold does not occur in normal runs.
   * - The last burst of a post-pass region can be shorter than four beats.
     - Raw-map tails, guide-row tails and 4 KB splits.
   * - Mutants 15 (scheduler) and 33 (store) are waived as equivalent without a proof.
     - In row 15, update_count is cleared in the idle state before any job can start. Row 33 also takes the
       export norm slot while the sequencer holds a finished zigzag's last flag, which changes nothing while
       the slot and sides hold until the norms arrive, and the assertion a_norm_target_held checks that in
       every run. Rows 8, 14, 24, 43 and 53 are proved equivalent by make prove MUTANT=8, 14, 24, 43 and 53.
   * - Eight mutant rows do not build, and selection's datapath is tested by one row, which is equivalent.
     - The constant operator of the draw hits part-select bounds and cast widths, which the simulator's width
       check refuses (rows 37, 40, 44, 45, 46, 48, 54 and 57). Replacement rows were drawn for the other
       units.
   * - The final tree has not been run through CI on two cores.
     - A two-core run (taskset -c 0,1, the other six cores loaded) of 2d59c79, before this release's changes
       to selection, the store, the cost channel's ports and the proofs, passed in 1 h 17 min 23 s with
       9,196 s of processor time. The final tree passed .ci/run on eight cores in 16 min 12 s with 6,825 s
       of processor time (doc/verification.rst, section 8.2), against 10,709 s for the release before.
   * - The write DMA and scheduler proofs are bounded at 12 to 64 cycles.
     - The register, read DMA and hazard proofs are unbounded by k-induction (make formal,
       doc/verification.rst section 7.7). The write DMA's request, beat and response tracking has no
       induction invariants yet (dma_write_proof at depth 12, dma_write_response at depth 16), and PDR did
       not close on the scheduler proofs within 15 minutes. The invariants that the proofs' harnesses
       assume as immediate assertions are not checked in simulation.
   * - The scheduler's job-length bound is proved on two small jobs only.
     - sched_length proves it at depth 64 for a 12-tile hierarchical job with fixed engine timing, and
       sched_timing at depth 52 for the first 8-tile tile-based job after reset with free engine timing
       (accept within 1 cycle, tiles within 2, post units within 2, bound 48 cycles) (make formal). The
       12-tile job under free timing was not run, and other job sizes are checked by the 60 jobs of
       sched_random.
   * - The PE is not built hierarchically in the simulator.
     - Verilator 5.052 does not substitute a hierarchical block with a parameter port (dgv_pe has
       BypassBeats), and its wrapper closes a false combinational loop through the PE interface. Every
       instance is compiled, so the engine testbench is built at -O1 to keep its build short.
   * - The held-tile tests run on the RTL only.
     - top_held_export_error, top_held_map_error, top_held_read_error and top_held_abort count the tile
       commands that each engine takes inside dgv_top, so they cannot run on a gate-level netlist. A job of
       fewer than four tile commands never fills both engines, and the tests refuse such a configuration.
   * - Some checks are reached by few tests.
     - The PE testbench's fixed disparity ranges never clamp the norm, which only its random ranges and
       engine_max_cost reach. The flush cover points of the cost channel, pyramid and boundary unit are hit
       once each in the coverage selection. With held export beats not cleared on a flush,
       nodeplane_export_flush_t8_l64 still passes, because no beat is held at its flushes, and only
       nodeplane_export_flush_t4_l16 fails through a_export_flush.
   * - No test of the coverage selection makes both clients of an engine's request mux ask in one cycle.
     - The branch of dgv_request_mux that alternates between two requests at once was hit before this
       release's changes to selection's timing and is missed now (make coverage, doc/verification.rst
       section 6.1.3). The top-level unit keeps 95.8 % of its branches.
