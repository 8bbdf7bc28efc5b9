==================================================
Dungarvan-SDE Stereo Depth Engine: Known Issues
==================================================

1 Open issues
=============

Each open issue, missed target and feature not yet built is listed below with its reason. Tests named in
dv/tests/known_fail.list run in every test run and are reported, and each has a line here. No test is
listed there at present.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - issue
     - reason
   * - The export stream holds 1,792 data flops at ChainHops = 2, 1,536 more than with a one-cycle read.
     - A drain word comes back 2 · ChainHops + 3 cycles after its grant, so the output buffer of the export
       stream holds 2 · ChainHops + 4 beats of 128 bits, and the north and south words, which are read in
       the core, are delayed by 2 · ChainHops + 2 cycles to keep the beats in order.
   * - The first-pass copies of the border edges take 18,432 flops per engine.
     - The south border row can be any row of an edge tile, so every group keeps a copy of 128 values of 16
       bits for it, and one more copy above the column keeps the north border edge (dgv_np_north_copy). The
       store organized by function kept one copy of 4,096 bits for both edges.
   * - The norm ring takes 16 register files per engine, two in each group.
     - Each group keeps the ring of its own four row pairs, two words of 128 bits for each of the 33
       diagonals, which fills two register files of 128 words but holds only 66 of them.
   * - The proof of lane-group mutant row 81 rests on three rules that are checked only in simulation.
     - Row 81 sets the second-pass outer values of west and east lane edges that leave the tile and carry
       zero to ones. It is proved equivalent at the values that are read (make prove MUTANT=81,
       doc/verification.rst, section 6.2) under three rules of the core's tile constants, zigzag fields and
       record control. dgv_np_array_checker asserts them in every simulation run (a_tile_held,
       a_norm_source, a_record_control), but they have not been proved on the core.
   * - Every unit but the store times its ports against one clock latency at both corners.
     - syn/dgv_top.sdc times the ports against a virtual clock whose source latency of 150 ps stands for the
       tree of the neighbouring unit, at WC and at BC alike, although every tree is shorter at BC. The lane
       group keeps it, although its tree reaches its registers after 172 to 446 ps at WC and 114 to 263 ps
       at BC, because with 300 and 450 ps its outputs missed hold at BC after routing by up to 7 and 15 ps
       (make pnr UNIT=dgv_np_group, on the group's RTL before its index port). The store unit times its
       ports against the clock at a register of its core's sequencer instead, which follows the corner.
       Its tree reaches the core's registers at 885 to 935 ps at WC and 510 to 555 ps at BC, and against
       one latency of 600 ps at both corners every input took up to 400 ps of hold buffers at WC, on which
       the port paths then missed setup (−22 ps on the RTL of this release before the reset registers,
       against +108 ps with the reference, make pnr UNIT=dgv_np_array_flat). The store unit's hold repair
       keeps 100 ps in hand, which was set for the single latency. At 64 rows it inserts about 60,000 hold
       buffers and reaches its limit of buffers after clock tree synthesis and again after global routing.
       The least hold slack at WC was then 12 ps, between two registers of a group's data chain. With the
       north copy above the column it is 34 ps at WC and 32 ps at BC, the latter between two registers of a
       group's return chain. A smaller margin has not been tried.
   * - The outer south edge of the bottom lane group and 64 of the 80 bits of the top group's outer north
       edge are unread.
     - The eight groups are one netlist, so the bottom group drives a south edge that no group below reads,
       and the top group a north edge of which the north copy takes only the message. No checker reads the
       rest. Each edge has a lint waiver with its reason in rtl/lint_waivers.vlt. Every group also forms
       the second-pass value of its top lane's north edge from the first bank slot of north_in, which only
       the top lane of group 0 reads.
   * - The store checker's rule on the next tile's west records finds the promotion from done.
     - a_next_west_loaded (dgv_nodeplane_checker) checks that a tile whose west records were all taken by
       its promotion starts with its west side loaded. The checker sees no promote signal, so it takes
       done with a second tile queued as the promotion, which holds while the sequencer reports done in the
       cycle after finish. The rule does not check the converse, that a tile whose west records are
       incomplete at its promotion starts with its west side not loaded.
   * - Every unit testbench but those of the store and the engine sets its clock in an initial block.
     - A random initial state of one then gives a falling edge at time 0, and a testbench whose processes
       run on the falling edge (cost, pe, rdma, regs, sched, select, wdma and the RAM testbench) draws one
       more random value before reset, so its stimulus depends on the initial-state seed. No check is
       affected, and every run remains repeatable from its seeds. The store and engine testbenches take the
       clock's start value in its declaration (design review case I1).
   * - CI runs no test that ends an edge tile in each lane group.
     - top_tile_edge_groups and the random edge-group tests (top_random_edge_groups, _2 and _hops1), which
       cover design review case T1, left CI for their length and run in make regress. CI keeps the store's
       directed test of that case (nodeplane_promote_west_t4_l16) and top_tile_edge.
   * - tb_top checks no assertion and counts no coverage before edge ChainHops + 4 of a run.
     - The reset registers in front of the units power up with unknown values, and the store's lane groups
       and its checker follow the core through ChainHops registers, so the checkers would see the power-up
       state in the first edges. With the shortest initial reset of the tests (four edges) and ChainHops = 2,
       the first edge at which the units run after it is not checked. Every later reset is checked from its
       first edge, and make gate-reset checks the power-up cycles on the netlist.
   * - The engines and dgv_top have not been laid out whole.
     - The engine's own logic is the engine control (dgv_engine_ctrl), which routes clean as a unit (make pnr
       UNIT=dgv_engine_ctrl_flat), and dgv_engine and dgv_top hold no logic of their own besides the reset
       register in front of each unit. Their layouts would be floorplans of their units as hard blocks,
       and have not been built, although every unit now routes.
   * - Hold slack at the fast corner is 14 to 37 ps in the routed units, and 18 ps at the slow corner in the
       store unit at 64 rows.
     - make pnr-table. No unit misses, but the margin is thin. The port timing of syn/dgv_top.sdc gives the
       neighbouring unit's clock a latency of 150 ps, while the trees of the deeper units reach their
       registers after 195 to 312 ps (upsampler 312 ps, DMAs 228 ps, post-filter 233 ps, register block
       195 ps). Every unit met with that figure, but it is below their own trees. The cost channel's tree
       reaches its registers after up to 413 ps, and hold repair added 6,073 buffers to its layout (make
       pnr UNIT=dgv_cost_flat).
   * - The whole design meets 400 MHz in synthesis before buffering with 19.5 ps to spare, and in the layout
       estimate with 43 ps.
     - make synth. The worst paths are the norm multiplies of the PEs, from the message sums to the part
       products, which have 342 ps to spare when the PE is synthesized alone (make synth TOP=dgv_pe
       FILELIST=dv/unit/pe/pe_rtl.f). Synthesis of the whole design
       moves a path by 50 to 150 ps between small changes of the RTL elsewhere, so a later change can show
       a miss on paths that it does not touch. No layout of the whole design has been made, so the estimate
       is the only whole-design figure after buffering.
   * - The cost channel misses its rate at L = 16 on levels 1 and 2.
     - It takes 2.15 and 2.34 cycles per level-0 row against ceil(L / 8) = 2, because narrow coarse tiles
       each need a fresh fill bound by read latency (cost_rate_l16). At T = 32 it costs no utilization, and
       at T = 4 the cost channel is slower than the PEs even at its nominal rate. The utilization of both
       jobs (top_util_hier_l16_t32 and top_util_hier_l16_t4) is given in doc/specification.rst, section
       7.2. A second attempt let a tile take over the chunks it shared with the tile before it (2.00 cycles
       at every level, 56.84 % at T = 4), but a block-based job at L = 16, T = 4 with an overlap of 10
       (top_block_overlap) then stopped making progress, and the change was withdrawn.
   * - The node-plane store misses its required size. The requirements give each engine 1 Mbit of 16-bit
       messages (2 Mbit for both engines) and 256 Kbit of costs (512 Kbit for both). Each engine holds
       2 Mbit of messages (4 Mbit for both), 64 rows of two parity banks of 256 words of 64 bits, and
       1 Mbit of costs (2 Mbit for both), 32 row pairs of one RAM of 128 words of 256 bits.
     - The message banks are 256 words deep because a bank of 192 words, the size that 2HTL messages
       suggest, overflows at L = 128 and T = 4 (doc/specification.rst, sections 4.2 and 8). Costs are kept
       at 16 bits so that coarse sums are not clipped, and each row's ring of 64 words holds the T + 3
       columns that the cost channel writes ahead of the back.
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
   * - CI misses the 90 minutes that a two-core run may take, and its processor time is above its aim of
       about 5,000 s.
     - The two-core run of this tree (taskset -c 2,3, empty HOME, clean clone of 2cd63cf, nothing else
       running) passed every step in 104 min 57 s, with 12,172 s of processor time in the foreground steps
       (doc/verification.rst, section 8.2.10). That is under the 120 minutes past which a run does not land.
       The same steps took 7,162 s in the two-core run of ea08cc9 (62 min 20 s), and the formal step, whose
       proofs the tree changes only by the scheduler's drain register, went from 1,440 s to 2,567 s, so the
       machine ran about 1.7 times slower than on that day. On a machine of that earlier speed the run
       would take about 62 minutes, but a machine as slow as this one was today needs about 105. The
       release tree's run took 56 min 14 s and 6,498 s. The error, abort and accuracy tests added since
       account for most of the difference. One build per testbench for test and coverage, the mutants' stop
       at the first mismatch and 23 long tests moved to make regress brought the tree before the lane
       group's mutant rows joined CI to 5,670 s (section 8.2.6), and those 12 rows added about 800 s. Row 83
       is killed only at 16 chain hops, so its copy builds the whole engine testbench. Shorter proofs,
       smaller frames and fewer top-level tests in the test step were not tried.
   * - The formal step can run past its limits on a heavily loaded machine.
     - .ci/run gives each proof 1,800 s of wall-clock time. On two cores with nothing else running, the 23
       proof runs passed in 699 s, the longest (sched_tiles) in 304 s (doc/verification.rst, section 8.2.3).
       On the shared machine at a load average of about 28, regs_cover alone took 2,406 s of wall-clock time
       for 338 s of process time (make formal, 2026-12-22), and in an earlier CI run at a load average of 15
       to 60, sched_tiles and regs_cover passed the limit of that time, 2,400 s, with a small share of a core.
       CI on a machine shared with other heavy work can therefore fail in the formal step.
   * - The write DMA's beat buffer accounting and no-gap rule are proved only 12 cycles from reset.
     - Its AW and table rules, response order, B routing, response accounting and W stream rules are
       unbounded by k-induction (dma_write_proof, dma_write_order, dma_write_routing, dma_write_response,
       dma_write_bursts). The rules a_beat_count, i_write_beats and a_w_no_gap are checked only by
       dma_write_stream, a bounded proof at a depth of 12 (make formal). ABC's PDR and k-induction at
       depths of 2 and 3, with harness lemmas on the beats of each client's unstarted table entries, did not
       decide dma_write_stream in five runs of up to 20 minutes at a load average of 8 to 23
       (doc/verification.rst, section 7.1).
       The invariants that only the harness states (i_write_open, i_write_lengths, i_write_beats) describe
       the harness's own environment and are not checked in simulation.
   * - The scheduler proofs are bounded at 32 to 64 cycles.
     - Two attempts at an unbounded job-length proof did not close (doc/verification.rst, section 7.3). A
       k-induction of sched_timing at a depth of 52 with walk, tag and idle lemmas was stopped after 10
       minutes, with its base case at step 19 and its induction step at step 43. A k-induction of those
       lemmas alone at a depth of 3 led to a reachable state that the idle lemma excludes (the entry below).
       The scheduler checker states the walk, tag and idle rules (a_walk_iter, a_walk_position,
       a_tile_walking, a_tag_order, a_tag_place, a_lo_range, a_idle_empty), and they hold in make test
       SUITE=sched, but no proof uses them.
   * - No kept proof reaches an error or abort while a tile command waits for its engine.
     - A command held in the scheduler's command register when an error or abort arrived was cleared only
       after the drain, so in the done cycle an engine could take a tile of the ended job. A cover statement
       on a copy of the sched_faults harness, which is not kept, reached that state from reset in 10 cycles
       (doc/verification.rst, section 7.3). The register is now cleared with the flush, and
       a_no_command_at_done in the scheduler's checker flags a command taken in the done cycle. In
       simulation top_held_command_abort and top_held_command_error reach the case at the top level
       (doc/verification.rst, section 4.3), but no kept proof does.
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
     - top_held_export_error, top_held_map_error, top_held_read_error, top_held_abort,
       top_held_command_abort and top_held_command_error count the tile commands that each engine takes
       inside dgv_top, and the last two also read the scheduler's tile-ready and engine-room signals, so
       they cannot run on a gate-level netlist. A job of fewer than four tile commands never fills both
       engines, and the tests refuse such a configuration, as the last two refuse a job of four or fewer.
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
