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
   * - The node-plane store and message array do not route, alone or as one unit.
     - Laid out alone, each stopped at global routing after two attempts in the release before (make pnr
       UNIT=dgv_msg_array_flat and UNIT=dgv_nodeplane_flat), bound by the 17,500 nets that they share. They
       are now also laid out as one unit, dgv_np_array_flat, with the 64 dgv_pe layouts as hard blocks in
       eight stripes of eight lanes, each beside four columns that hold the 52 register files of its rows,
       and the 34 register files that serve every row in the middle of a 1,282 by 492 µm die
       (syn/np_array_macros.tcl). Synthesis gives 220,860 cells, 45,207 of them registers, and 450
       register files, with +25 ps in the layout estimate. With M9 as the top layer the full unit missed
       setup after clock tree synthesis at 16,506 endpoints (worst −3,762 ps, in the message banks'
       lane_msg registers, which the stripes spread over 1.28 mm), and repair left −1,790 ps at 7,694
       endpoints. That run did not end within this release. The same stripes at 16 rows
       (dgv_np_array16_flat, 81,762 cells, 124 register files) were laid out twice. With M7 as the top
       layer, global routing ended 15,454 tracks over the adjusted capacity, 12,507 of them on M6. With M9,
       global routing left 1,333 tracks and detailed routing ended with 8,527 violations, 7,818 of them
       minimum-step faults on M8, and unrouted nets, which is the best figure. No routed netlist exists
       for make equiv, so the store's and array's own logic (banks, sequencer, beat decode, dgv_recip_rom)
       is in no routed unit. The store and array are now rebuilt as eight lane groups beside a core
       (design specification, section 4.8). The units named above were organized by function and have
       been retired, and neither the lane group nor the unit in its new form has been laid out yet.
   * - A lane group has 1,446 signal pins, above the specification's budget of about 1,000 to 1,400.
     - Every group takes the cost store word (256 bits) and the west and east import beat (128 bits), and
       returns a drain word (128 bits), although only one group uses each of them at a time. Sending the
       cost word in halves would halve the rate at which the cost store is filled. Synthesis of the group
       alone (make synth TOP=dgv_np_group FILELIST=dv/unit/nodeplane/np_group.f) gives 102,279 cells,
       19,452 of them registers, 58 register files and +90 ps.
   * - The export stream holds 1,792 data flops at ChainHops = 2, 1,536 more than with a one-cycle read.
     - A drain word comes back 2 · ChainHops + 3 cycles after its grant, so the output buffer of the export
       stream holds 2 · ChainHops + 4 beats of 128 bits, and the north and south words, which are read in
       the core, are delayed by 2 · ChainHops + 2 cycles to keep the beats in order.
   * - The first-pass copy of the north and south border edges takes 18,432 flops per engine.
     - The south border row can be any row of an edge tile, so every group keeps a copy of 128 values for
       it, and group 0 one more for the north border, where the store organized by function kept one copy
       of 4,096 bits.
   * - The norm ring takes 16 register files per engine, two in each group.
     - Each group keeps the ring of its own four row pairs, two words of 128 bits for each of the 33
       diagonals, which fills two register files of 128 words but holds only 66 of them.
   * - Nine of the 16 mutant rows of the lane group and the store's core are not killed, so they do not run in CI.
     - Rows 75 to 90 of dv/mutants/mutants.tsv were drawn over dgv_np_group and dgv_np_core and committed
       before they ran. Rows 76 to 80, 84 and 90 are killed. Rows 75, 81 and 82 change values that no lane
       reads (copy writes after the last read, outer values of edges marked zero, the north copy of an inner
       group), and their proofs with make prove were stopped undecided. Rows 83 and 88 survive every
       nodeplane and engine test tried on them. Rows 85 to 87 and 89 stall the export order and reach the
       runner's 300 s wall-clock limit before a testbench's cycle watchdog, which is no kill. The rows carry
       the unit np_array, which is not in dv/mutants/ci_units.list until each of them is killed by a named
       test or proved equivalent. The rows of the store's other modules (unit nodeplane) still run in CI.
   * - The port timing takes one clock latency at both corners.
     - syn/dgv_top.sdc times every port against a virtual clock whose source latency stands for the tree of
       the neighbouring unit, and gives the unit's own clock the same ideal latency before clock tree
       synthesis. It is 150 ps by default, 440 ps for the store, 470 ps for the array and 450 ps for the two
       as one unit (syn/config.mk). A tree is shorter at BC than at WC, so outputs of a large unit can miss
       hold at BC before repair. At 16 rows the store and array had 578 hold misses after clock tree
       synthesis (worst −119 ps, at the done output), which repair closed with 3,860 buffers, where the store
       alone had shown 21,286 (worst −714 ps) against an ideal clock.
   * - The engines and dgv_top have not been laid out whole.
     - The engine's own logic is the engine control (dgv_engine_ctrl), which routes clean as a unit (make pnr
       UNIT=dgv_engine_ctrl_flat), and dgv_engine and dgv_top hold no logic of their own. Their layouts would
       be floorplans of their units as hard blocks, and neither can be built while the store and the message
       array do not route.
   * - Hold slack at the fast corner is 12 to 37 ps in the routed units.
     - make pnr-table. No unit misses, but the margin is thin. The port timing of syn/dgv_top.sdc gives the
       neighbouring unit's clock a latency of 150 ps, while the trees of the deeper units reach their
       registers after 195 to 285 ps (upsampler 285 ps, DMAs 228 ps, post-filter 233 ps, register block
       195 ps). Every unit met with that figure, but it is below their own trees. The cost channel's tree
       reaches its registers after 422 to 453 ps, and hold repair added 5,009 buffers to its layout (make
       pnr UNIT=dgv_cost_flat).
   * - Three endpoints of the whole design miss before buffering, by up to 11 ps.
     - make synth (2,270,084 cells, 434,718 registers, 639,144 µm², 1,164 macros) meets 400 MHz in its layout
       estimate with 24 ps to spare. Before buffering, the PE's norm sum register part_q[3][1][22] of lane
       57 of each engine misses by 11 ps (sum_q[3][10] drives 21 loads) and the scheduler's update_count by
       1 ps. The boundary unit's layout divider, the pyramid's weigh_beat and selection's layout multiplier,
       which missed before this release, are no longer among the 200 worst endpoints, and the descriptor
       path into an engine now ends at the engine control's register. The PE's own layout meets with
       +692 ps at WC. No layout of the whole design has been made, so the estimate is the only whole-design
       figure.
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
   * - Ten mutant rows do not build.
     - Rows 40, 48, 54 and 57 change a part-select bound or a cast width through the constant operator,
       which no longer draws constants inside brackets or cast widths. Rows 37, 44, 45, 46, 61 and 63 change
       the sign inside a cast width through the add and subtract operators, which still can. The simulator's
       width check refuses all ten, and every unit has killed rows besides them (make mutants).
   * - CI from a clean checkout takes more than 8,000 s of processor time.
     - A clean clone of this release's tree took 17,293 s of processor time and 40 min 3 s on eight idle cores
       (2026-12-21). Since then, generated files that hold a long testbench coroutine compile at -O0 (about
       700 s off the two engine builds and 130 s off four unit builds), the selection and node-plane coverage
       builds run at -O1 (about 210 s), and four top-level tests are shorter (about 130 s). A clean eight-core
       run of this tree is estimated at about 16,100 s, and it was not measured (doc/verification.rst, section
       8.7). The top level's builds and tests in both simulators and the proofs alone take about 8,400 s, so
       8,000 s cannot be reached without fewer or shorter top-level tests or proofs. A two-core run of this
       tree (2026-12-21) was stopped after 46 min with 5,401 s spent, lint, synthesis lint and formal passed and
       10 of the 15 test builds done, so a whole two-core run is expected to take more than two hours.
   * - The formal step runs past its limits on a heavily loaded machine.
     - In the CI run of section 8.2, at a load average of 15 to 60, sched_tiles and regs_cover passed the
       2,400 s limit of .ci/run with a small share of a core, so that run failed. Both passed in 725 s and
       714 s when run again on the same commit at a load average of about 5 (make formal), and all 19 runs
       passed in 1,395 s in a second CI run at a load average of 10 to 13, whose later steps had not ended
       when this release was landed.
   * - The write DMA's W stream and beat buffer rules are proved only 12 cycles from reset.
     - Its AW and table rules, response order, B routing and response accounting are unbounded by
       k-induction (dma_write_proof, dma_write_order, dma_write_routing, dma_write_response). The W stream
       rules with their invariants (a_w_state, a_w_open, a_w_token_place, a_beat_count), which the write
       DMA checker also states in simulation, did not close by k-induction at a depth of 2 in runs of 12
       to 21 minutes at a load average of about 20, so dma_write_stream stays a bounded proof at a depth of
       12 (make formal). The invariants that only the harness states (i_write_open, i_write_lengths,
       i_write_beats) describe the harness's own environment and are not checked in simulation.
   * - The scheduler proofs are bounded at 32 to 64 cycles.
     - Two attempts at an unbounded job-length proof did not close (doc/verification.rst, section 7.3). A
       k-induction of sched_timing at a depth of 52 with walk, tag and idle lemmas was stopped after 10
       minutes, with its base case at step 19 and its induction step at step 43. A k-induction of those
       lemmas alone at a depth of 3 led to a reachable state that the idle lemma excludes (the entry below).
       The scheduler checker states the walk, tag and idle rules (a_walk_iter, a_walk_position,
       a_tile_walking, a_tag_order, a_tag_place, a_lo_range, a_idle_empty), and they hold in make test
       SUITE=sched, but no proof uses them.
   * - No test reaches an error or abort while a tile command waits for its engine.
     - A command held in the scheduler's command register when an error or abort arrived was cleared only
       after the drain, so in the done cycle an engine could take a tile of the ended job. A cover statement
       on a copy of the sched_faults harness, which is not kept, reached that state from reset in 10 cycles
       (doc/verification.rst, section 7.3). The register is now cleared with the flush, and
       a_no_command_at_done in the scheduler's checker flags a command taken in the done cycle. make test
       SUITE=sched passes with the change, but no simulation test and no kept proof reaches the case.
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
       top_request_mux reads the request muxes inside each engine, so it also runs on the RTL only.
   * - The PE's norm clamp cannot be reached at L = 16, 64 and 128.
     - There L · RECIP(L) is exactly 2^18, so pe_norm_clamp_l16, pe_norm_clamp_l64 and pe_norm_clamp_l128
       reach only the limits themselves. The clamp is passed by pe_norm_clamp_l23, pe_norm_clamp_l67 and
       pe_norm_clamp_l126, the random ranges and engine_max_cost (make test SUITE=pe).
   * - The engine testbench holds no boundary unit.
     - engine_export_flush backs the exports up by holding the testbench's export ready low, as the boundary
       unit does when its writes do not drain. A flush of dgv_engine while its boundary unit's write client
       is held runs only at the top level (top_flush_points, export point).
   * - Both write clients of an engine's request mux ask in one cycle only a few times per job.
     - A tile either exports or writes maps, so selection and the boundary exports ask together only while
       the exports of one tile still wait as the next tile on the same engine writes its first results.
       top_request_mux sees this in 3 cycles of its job against 9,486 at the read muxes (make test
       SUITE=top TEST=top_request_mux), so it requires one such write cycle and 200 read cycles.
