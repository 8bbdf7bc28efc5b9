=================================================
Dungarvan-SDE Stereo Depth Engine: Design Review
=================================================

1 Findings
==========

The plan was reviewed before design work by reviewers who had no part in it and worked concrete cases
through it. A second review of the plan added cases S1 to S3, a review of issue ahead of release
(specification, section 5) added cases P1 to P6, and a review of the store and message array built as a
column of lane groups added cases R12 to R16. Case T1 was found by a failing top-level test, case T2 by a
regression run from a random initial state, case T3 by a reading of the store checker's reset against it,
case T4 by the flush rule of the selection and boundary checkers, case T5 by resets at random points of
tile-based and hierarchical jobs, and case I1 by the random initial-state runs (Verification, section 8.2.5).
A review of the release candidate added cases C1 to C3, and case C4 was found by checking the reasons of the
synthesis timing exceptions against the requirements. Every finding below was checked against the plan. The
fix of every finding is part of the design specification and the RTL, except those of T2, T3, T5 and I1,
which are faults of a checker or a testbench. The table gives the failing case, its severity, the fix, and
the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 5 35 12 28 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - L = 64, T = 8, front at column 16: level 1 writes column 16's slots into the storage of column 8,
       which level 8 reads later in the same step. The cost store overlaps in the same way.
     - data corruption
     - live window of T + 2 message columns and T + 3 cost columns, T · L ≤ 512 kept
     - slot-liveness checker bound to the store in every test that instantiates it; nodeplane suite and
       engine_t8_l64, engine_t4_l128, engine_t32_l16, all passing
   * - R2
     - tile-based, two tiles with OV = 0: a node writes its outgoing message into the import entry and
       reads it back as the neighbour's message in the next outer iteration
     - data corruption
     - imports are read-only for the sweep, exports go to a separate buffer
     - model self-check (test_job); top_tile_k2_ov0, top_tile_k3_ov6, top_tile_k2_ov4 and top_tile_k3_ov0
       pass, with the scratch records compared to the model's
   * - R3
     - hierarchical, N = 2, K = 2: seeds expanded only at the first sweep, so the second sweep starts from
       stale messages
     - data corruption
     - the seeded initial message fills the interior at every sweep of a seeded level
     - model self-check (test_job); top_hier_k2 and top_hier_k2_three_levels pass
   * - R4
     - half-resolution hierarchical job with N = 2: level 1 started unseeded, so level 2 was wasted
     - missed target
     - finest level f; every level below f + N − 1 is seeded
     - model self-check (test_job); top_half_res_hier and top_hier_max_cost pass, and top_seeds_read
       counts the seed-map reads and checks that the model's maps change without them
   * - R5
     - block reset alone with reads in flight, then a submit in the first cycle: stale R beats and B
       responses are taken for the new job
     - data corruption, hang
     - the block reset is also the reset of both AXI interfaces; nothing from before reset is delivered
     - top_reset_submit, top_reset_read and top_reset_write (memory model and driver reset together); dma
       and regs suites reset in mid-traffic
   * - R6
     - hierarchical, N = 4, 1280x800, OV = 16: level 3 has a tile pitch of 0 and never completes
     - hang
     - OV below half of H(l) and TW(l) at every level run, else reason OVERLAP
     - regs_reject, passing (code 12 from both the model and the RTL)
   * - R7
     - L = 64, T = 8, level 1: 67 right census codes per row at 8 per cycle take 1,152 cycles per step
       against 1,056
     - missed target
     - 16 census codes per cycle; the cost channel runs ahead into the next sweep
     - cost_rate_l64, passing at 8.00 cycles per level-0 row at levels 0 to 2; make framerate-team-sim,
       32.11 frames/s at 1280x800 and L = 64, with 0.01 % lost to store waits for costs
   * - R8
     - level 2 with 1 to 3 beat strided bursts: 16 bursts in flight cover only 195 cycles of latency
     - missed target
     - pixel buffers hold 64-byte row chunks, so image reads are four beats or more
     - cost_rate_l64, cost_rate_l128 and cost_rate_l16 at 200 cycles mean read latency; L = 16 misses at
       levels 1 and 2 (known issue); make framerate-team-sim at 200 cycles mean read latency, 89.00 %
       utilization
   * - R9
     - the next zigzag needs norms formed after the previous zigzag's last disparity, and the truncation
       inside the recursion makes a 3.1 ns path
     - missed target
     - zigzag period of 2L + 6 or less, truncation outside the loop
     - pe and engine suites measure 2L + 5; synthesis of the message array meets the clock by 141 ps, and
       make synth of the whole design with lane groups by 8 ps in its layout estimate, on a norm sum path
   * - R10
     - one running and four queued jobs finish before software reads a record, and one is lost
     - minor
     - a job starts only when a completion record is free
     - regs_r10, passing; top_five_jobs
   * - R11
     - software rewrites the upsampler LUTs for a queued job while a half-resolution job runs
     - data corruption
     - the LUTs are part of the descriptor
     - regs unit test checks the LUTs of every queued descriptor; top_half_res_luts
   * - R12
     - a register on the ports between adjacent lane groups alone: the group edge rows (7 and 8, 15 and
       16, and so on) take the neighbour's north or south message one beat late and subtract the norms of
       two zigzags back, because at a period of 2L + 5 the norm path from the capture register to the
       next zigzag's first beat has no spare cycle. A register on every lane instead raises the period to
       2L + 6 and uses most of the second pass's bypass margin.
     - data corruption at every group edge, or lost utilization
     - the ports between abutting groups are one-cycle paths with no register of their own, driven by
       registers that already exist (norm capture, bank output, PE output register). A stage that the
       layout needs goes on every lane, and the specification then states the new period.
     - engine tests bit-exact on all 64 rows at hop counts 1 and 2, with the zigzag period measured
       (engine_t8_l64, engine_t4_l128, engine_t32_l16 and those of Verification, section 4.6);
       assertion in the store's checker that each north and south port carries the receiving lane's beat;
       make framerate-team-sim at two hops, 89.00 % utilization with 0.75 % lost to the period beyond 2L + 4;
       make pnr UNIT=dgv_np_group, which puts each north port at the x of the south port that it meets;
       in the layout the ports between groups meet setup at WC with 525 ps and hold at BC with 226 ps in
       the two-group column, and with 266 ps and 216 ps at 64 rows, where the two half-columns join under
       the core (make pnr UNIT=dgv_np_array16_flat and UNIT=dgv_np_array_flat)
   * - R13
     - levels 2 to 4: the upper bits of row r's cost are kept in the RAM of row r + 32, 16 or 8. With
       groups of eight rows, lane 3 at level 2 reads row 35 in group 4, either over a one-cycle path
       across three groups or over a pipelined path that joins the upper bits of one beat to the lower
       bits of another, which is wrong for every cost of 1024 or more.
     - data corruption at coarse levels
     - every bit of a row's cost is stored in the row's own group (wider cost words or more RAMs per row
       pair), and no cost is split across rows
     - engine_max_cost_l2, engine_max_cost_l3 and engine_max_cost_l4_half, each with at least a quarter
       of its costs at 1024 or more, and top_util_hier, bit-exact; assertion in the store's checker that
       no cost read crosses a group
   * - R14
     - the north and south import and export stores serve row 0 and the tile's last row, which in an
       edge tile can be any row, and the first-pass copy of the border edges is read back in the second
       pass of the same zigzag with three cycles to spare. Kept in the core, the copy returns 2B + 2
       cycles late for B hops, and the south edge row reads the values of the zigzag before.
     - data corruption in every tile with a south neighbour
     - the border copy is kept in the group that holds the edge row. The import and export rings stay in
       the core, organized by column, send the imported value and norm at the control word's latency and
       take the sender row's value back through the group's exit registers.
     - engine_tile_levels_ov0 and engine_tile_levels_ov10 (tiles with a south neighbour at levels 0 and
       2 to 4), engine_heights_ns and engine_costbound_l128_t4_r21 (21-row edge tiles), bit-exact
   * - R15
     - the core counts a cost column as arrived when it takes the last beat, and the write lands a cycle
       later. With one hop more on the cost stream than on the control word, a cost-bound zigzag
       (L = 128, T = 4, levels 1 and 2, odd tile height) reads the last row's old word. A tile switch or
       flush also ends 2L + 13 cycles after the last launch, while group outputs return 2B + 2 cycles
       after the last norms, so after an abort in a tile's last zigzag with a job queued a late norm
       marks an export slot full in the next job.
     - data corruption across tiles and jobs
     - every stream from the core to the groups travels one register chain with the same hop count, and
       the store reports idle and ends a flush only when every group has returned its idle bit through
       the chain
     - engine tests at hop counts 1 and 2, among them engine_costbound_l128_t4_r21 and engine_heights_ns,
       whose store takes each tile command while the tile before drains; top_last_zigzag_abort;
       assertion in the store's checker that no group output arrives while the store is idle; synthesis
       keeps each group's chains apart, and at ChainHops = 2 every chain input of every group meets setup
       at WC with 650 ps or more at 64 rows (make pnr UNIT=dgv_np_array_flat)
   * - R16
     - seed expansion in the core forms 1,632 bits of initial messages on every beat, and each group
       needs its share on every beat of a seeded zigzag. An addressed bus cannot serve that, and a
       broadcast runs 1,632 wires along the whole column beside the 1,024 belief bits.
     - missed target (the column does not route)
     - the core sends each group the parent terms of its rows one zigzag ahead, and the group forms the
       initial messages. A group has a budget of about 1,000 to 1,400 signal pins, and one group and then
       a column of two groups with the core are laid out before the full column.
     - make pnr UNIT=dgv_np_group: one group of 1,303 signal pins with its eight dgv_pe layouts and 58
       register files on a die of 206 by 458.6 µm routes with no DRC violation and no unrouted net, with
       setup slack of +491 ps at WC and +1,300 ps at BC and hold slack of +40 ps and +22 ps, and make
       equiv UNIT=dgv_np_group passes; the two-group column and the full unit (make pnr
       UNIT=dgv_np_array16_flat and UNIT=dgv_np_array_flat) route with no DRC violation, no unrouted net
       and no negative slack at WC and BC, and make equiv passes for both;
       engine_tile_seeded, engine_seeded_hier, top_hier_k2, top_half_res_hier and top_hier_max_cost,
       bit-exact
   * - T1
     - tile-based, 100x183, TW = 48, OV = 4, L = 16, T = 4, second outer iteration, edge tiles of 63 rows
       (top_tile_edge_groups, eighth job): the store takes the last west import beat of the next tile
       (44, 60) in the cycle in which tile (88, 0) ends and the next tile is promoted. The flag of the next
       tile's west records is set at the end of that cycle, after the promotion has copied it, so the tile
       starts with its west side not loaded and takes a later tile's west records as its own. The store's
       checker reports an import beat of no tile (dgv_nodeplane_checker, engine 0, 600,381,250 ps).
     - data corruption and hang
     - the record control (dgv_np_vimp) also carries a last west beat of the next tile taken in the
       promotion cycle into the new tile's west side
     - nodeplane_promote_west_t4_l16, which holds that beat until the promotion cycle; top_tile_edge_groups
       and the random edge-tile tests top_random_edge_groups, top_random_edge_groups_2 and
       top_random_edge_groups_hops1 (every lane group and row, ChainHops 2 and 1), bit-exact; the store
       checker's a_next_west_loaded in every nodeplane, engine and top-level run
   * - I1
     - nodeplane_export_t8_l64 (seed 16) at INIT_SEED 1003 against 1001, 1002 and 1004: the same stimulus
       gives other zigzag period ranges and gaps between tiles (tile 4's longest period 1,484 cycles
       against 154), and ten more export tests and engine_tile_ov0 (seed 11, INIT_SEED 1001, second and
       third tiles 29 and 32 cycles later) do the same. The node-plane and engine testbenches set their
       clock to zero in an initial block, so a random start of one gives a falling edge at time 0, and
       the processes clocked on the falling edge draw one more value before reset. Every check passed.
     - stimulus depends on the initial state (testbench), design not affected
     - both testbenches take the clock's start value in its declaration
     - the eleven export tests and engine_tile_ov0 at INIT_SEED 1001 to 1004, the same log as without
       INIT_SEED; nodeplane_export_t8_l64 in the second simulator, which starts only the modules under
       rtl/ from random values, the same log at INIT_SEED 1001 and 1003 and without it
   * - T2
     - top_util_hier_l16_t32 (256x128, L = 16, T = 32, three levels, ChainHops 2), seed 75, from a random
       initial state: the lane groups leave reset 2 · ChainHops cycles after the core, and their lanes'
       power-up valid and first bits reach the end of the checker's lane line in the first cycle after
       the core's reset. The checker marked the belief direction as known and compared two unreset
       direction registers at 23,750 ps (a_belief_descending, dgv_np_array_checker). No control state of
       the RTL depends on its initial value, and the store takes no command before groups_ready.
     - false failure (checker)
     - the checker's belief trackers stay clear until groups_ready
     - top_util_hier_l16_t32 at its seed and at initial-state seeds 1 to 4; the node-plane and engine
       suites at two more initial-state seeds, passing
   * - T3
     - a reset in mid-tile at ChainHops 2 while the lanes of both engines hold beats: the store checker
       took its reset from the core's reset delayed by ChainHops + 1 cycles, while group 0 clears its
       lanes one cycle after the core, so a_beats_whole saw a beat cut by the reset (19,088,750 ps with
       the reset held to cycle 7,632)
     - false failure (checker)
     - the store checks that read group 0's beats or banks are held in reset while the delayed core reset
       or group 0's reset is asserted
     - top_reset_zigzag (seed 28, reset at cycle 6,000), passing; it fails on the earlier checker
   * - T4
     - block-based 64x32, TW(0) = 32, L = 16, T = 4, memory latency 4: an SLVERR on one of engine 1's map
       write responses (any of the job's write responses 498 to 510) one cycle before engine 0's last map
       write response. Selection's done, registered in the cycle before the flush, is high in the flush's
       first cycle (a_flush_refuses, dgv_select_checker, engine 0). An ABORT 0 to 7 cycles after the
       SUBMIT's response at memory latency 1, in any algorithm, does the same in engine 0's boundary unit,
       whose block-based tile finishes at once (a_flush_refuses, dgv_boundary_checker). ChainHops 2 and 16.
     - flush rule broken, and the failed job's update count may include a discarded tile
     - the flush masks the done at the port of selection, the boundary unit, the store, the cost channel,
       the pyramid unit, both post units and the engine control, one gate after the register or counter
       that holds it, and each of their checkers asserts that no done is reported during a flush
     - the select, boundary, engine, nodeplane, cost and post suites and top_write_error, top_abort,
       top_held_abort, top_held_export_error, top_held_map_error, top_flush_points, top_last_zigzag_abort,
       top_held_command_abort and top_held_command_error, passing; mutant rows 16, 28 and 62 of the changed
       files, killed; the directed tests top_flush_error_tile_end, top_abort_block_release and
       top_abort_tile_end
   * - T5
     - tile-based, 64x40, L = 16, T = 4, TW(0) = 32, OV = 2, K(0) = 2, memory latency of one cycle, a
       reset while the tiles export their records at the end of outer iteration 1: after the fix of T3,
       a_export_reset compared group 0's reset, which falls one cycle after the core's, with the export
       valid taken through the line of ChainHops + 1 registers, which still showed the beats held before
       the reset. The rule fired in the cycles after the reset at ChainHops 2 and 16, and resets of 2 to
       20 cycles at random points of tile-based and hierarchical jobs failed in the same way in about
       7 % of cases. The core resets its held count and flight line, so its own stream is empty after
       reset.
     - false failure (checker)
     - every rule on the core's tile, cost and boundary signals alone, a_export_reset included, takes
       the delayed core reset, which is in the time of those signals
     - top_reset_export; the reset test with this job at eleven reset points and with a hierarchical
       job (96x48, N = 2) at six, at ChainHops 2, and the first six points and three hierarchical points
       at ChainHops 16, all passing with the next jobs bit-exact. At ChainHops 2 the earlier checker
       fails at four of the eleven tile-based points, whose resets come at cycles 3,892 (twice), 3,926
       and 4,300, in engines 0 and 1. The node-plane suite, engine_export_flush, engine_t4_l16,
       engine_tile_ov0, engine_tile_edges, engine_tile_seeded, engine_t32_l16_hops16, top_reset_submit,
       top_reset_read, top_reset_write, top_reset_zigzag, top_tile_edge and top_util_hier pass.
   * - C1
     - every lane group held the first-pass copy of the north border edge (16 bits by MaxDisp), which only
       group 0 writes and reads: seven idle copies per engine, 28,672 flops in the two engines, about 6 %
       of the block's registers, and 8,178 cells in each group layout
     - area
     - one copy per engine (dgv_np_north_copy) on group 0's north edge, with its own beat and reset chains
       of ChainHops registers, so it writes and reads in the cycles of the south copy; the groups stay one
       netlist
     - the node-plane and engine suites, the top-level tile and hierarchical tests, dgv_np_north_copy_checker
       (a_copy_written: a read that the PEs do not bypass finds a word of the same zigzag's first pass),
       mutant rows 100 to 102 killed; make pnr and make equiv of dgv_np_group, dgv_np_array16_flat and
       dgv_np_array_flat, clean at WC and BC
   * - C2
     - the read DMA read the head of each client's pending queue through the queue's read multiplexer (54
       loads on its read pointer), then compared it for the boundary hazard, arbitrated AR and drove the
       slot register loads in one cycle. One make synth run of the whole design missed 400 MHz by 130 ps on
       this path.
     - missed clock target
     - each client queue is a head register and a spare register behind it. The head is refilled in the
       cycle it issues, so one client still issues every cycle, and the hazard compare reads the head
       register, so a write that enters the table as the head is loaded already holds it.
     - rdma_random, rdma_random_2 and rdma_long (a read loaded in the cycle its write enters the table,
       one client issuing every cycle, one beat per cycle at 200 cycles of latency); the proofs dma_read and
       dma_hazard; mutant rows 94, 98 and 99 on the head logic, killed; make synth, make pnr and make equiv
       of dgv_dma_flat (+344 ps before buffering, clean at WC and BC)
   * - C3
     - make synth of the whole design with the registered read DMA queue heads: the store core's seed writer
       formed the tile's last parent column with adders from the sequencer's tile registers, compared it
       for seed_ready, and the handshake enabled 252 staging flops and the entry counter in the same cycle,
       which missed 400 MHz before buffering by 140.6 ps. The 64-row store unit's layout also named the path
       to seed_ready as its worst (+188 ps).
     - missed clock target
     - the last parent column is registered a cycle after the tile, which the load cycle covers, the window
       end is kept beside the window base, and the staging word follows the port while the writer is idle,
       so the wide enable is the busy flop; the store checker asserts that the registered bounds give the
       answer of the tile and the base whenever the writer can open
     - the node-plane and engine suites and the top-level hierarchical tests (top_util_hier at 87.94 % in
       the same 403,462 cycles); make synth (+8.0 ps before buffering), make gate-sim, make gate-reset;
       make pnr and make equiv of dgv_np_array16_flat and dgv_np_array_flat, clean at WC and BC
   * - C4
     - make synth of dgv_top took every path from rst_n off timing, because the layout would time the net
       once it is buffered. The design is laid out only unit by unit, and each unit's layout takes rst_n
       as a data input 500 ps after the clock, while dgv_top sent rst_n without a register to the
       register block, the scheduler, both DMAs and every unit of both engines. The net from the pin to
       most of the block's registers, across both engine columns, was timed nowhere, and its arrival
       requirement at the pin was unstated.
     - untimed path
     - a reset register (dgv_reset_stage) in front of each unit, six in dgv_top and six in each engine,
       kept apart in synthesis. rst_n loads only these 18 registers and is timed in the whole-design
       synthesis against the input delays of syn/dgv_top.sdc, and every unit enters and leaves reset one
       cycle after the pin, all in the same cycle (Interface, section 3). A unit synthesized alone keeps
       its reset port off timing, and its layout times it.
     - make synth (+1,975 ps from rst_n to each of the 18 reset registers and +866 ps on the worst path
       from one, before buffering), make gate-reset (handshake outputs low after the first edge in reset
       and every control output after the second) and make gate-sim, passing; tb_top's check that no
       handshake output is high from the first edge at which rst_n is low to the first at which it is
       high, in top_regs, top_reset_submit, top_reset_read, top_reset_write, top_reset_zigzag, top_queue,
       top_abort, top_write_error, top_read_error, top_tile_edge, top_util_hier and top_random_block,
       passing
   * - S1
     - L = 128, T = 4, front F = 7, even row: positions 2 and 6 share the odd parity bank and are both
       live, needing 256 words in a bank of 192
     - data corruption
     - 256 four-slot words per parity bank, 2 Mbit of messages per engine
     - nodeplane suite at (4, 128) with the slot-liveness checker (peak 256 of 256 words in one bank) and
       engine_t4_l128, passing
   * - S2
     - four-level job with the 9x7 census: 8-bit coarse sums saturate at every disparity, every disparity
       ties and the finer level is seeded towards zero
     - missed target (quality)
     - coarse sums kept at full width and saturated at 32767; every cost is stored at full width in its own
       row's RAM
     - model self-check of the pyramid (test_arith); cost_level4 and cost_coarse_only, passing
   * - S3
     - 116 rows, H = 64, OV = 8: a tile at every pitch gives a third tile with an empty core, rows 112 to
       115 are never written
     - data corruption
     - tile count 1 when the size fits, else ceil((S − OV) / (Z − OV)), so the last tile exceeds OV
     - model self-check of the tile grid (test_job); sched_rows116, passing
   * - P1
     - hierarchical, N = 2, 64x32, one tile per level, K = 2: level 0's second iteration has no neighbour,
       so it is released at issue and reads the level-1 seeds before selection has written them
     - data corruption
     - a tile waits for its own previous iteration (up to the later of itself and its last neighbour),
       and no tile of a level is released while a tile of the level above is in flight; the scheduler
       already did both
     - sched suite (release checked against the level above and the tile's own iteration), top_random_all
       and top_hier_max_cost with one-tile seeded levels, passing
   * - P2
     - level 1 and level 0 of 2x1 tiles, K = 2: "lowest unfinished iteration" releases level 0's first
       iteration at issue, while another sentence holds it until level 1 has finished
     - data corruption (specification)
     - the lowest-iteration rule applies within a level; across levels every release waits for the level
       above
     - sched suite, which fails a release before the level above has finished; top_hier_k2_three_levels,
       passing
   * - P3
     - last iteration of a coarse level exports nothing, so it "finishes" before its seed writes have
       responses and the next level reads stale seeds
     - data corruption (specification)
     - a tile finishes when its map, seed and export writes all have responses, as the engine's done
       already required
     - top_util_hier, top_hier_k2 and top_half_res_hier bit-exact, passing
   * - P4
     - SLVERR on an export while both engines hold an unreleased tile and a job is queued: a release may
       survive the flush or the drain may wait for a tile that is never released
     - data corruption or hang (specification)
     - the flush discards every issued tile and any release on its way, and the drain never waits for a
       tile to finish; the scheduler clears its release register in the flush and the boundary unit its
       release counts
     - sched_read_error, sched_write_error and sched_abort with the engine model holding unreleased tiles,
       boundary_flush, top_write_error, top_abort and top_held_command_error (a write error in a
       tile-based job while both engines hold unreleased tiles and a job is queued), passing
   * - P5
     - a level transition with slow write responses: the cost channel of an unreleased tile posts a read
       without room and blocks the boundary reads of the released tile behind it
     - hang (specification)
     - every requester of the read client posts a read only when it has room for every beat, which the
       cost channel and the boundary unit's rings already did
     - boundary_late_release, boundary_slow_responses and top_slow_export_responses, passing
   * - P6
     - a seed write accepted by the write DMA but not yet on AW is not in the hazard table, so the read DMA
       does not hold an overlapping read
     - data corruption (specification)
     - the write DMA enters a write in its table when it takes it, before AW, so the read DMA already holds
       such a read; a write that still waits in its client is ordered by the release rule, which puts
       boundary reads after the write responses of what they read
     - top-level memory scoreboard of boundary reads in every tile-based and hierarchical test, passing
