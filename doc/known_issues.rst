==================================================
Dungarvan-SDE Stereo Depth Engine: Known Issues
==================================================

1 Open issues
=============

Each open issue, missed target and feature not yet built is listed below with its reason. Tests named in
dv/tests/known_fail.list run in every test run and are reported, and each has a line here.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - issue
     - reason
   * - engine_random_3 fails its zigzag period check.
     - At T = 26, L = 19 on a 4-column, 37-row level-1 tile the testbench measures 69 cycles before one
       zigzag against the limit of 2L + 6 = 44. Every value is bit-exact. The store waits for costs there,
       and the testbench's classification of cost waits is in question. Not yet settled.
   * - The cost channel misses its rate at L = 16 on levels 1 and 2.
     - It takes 2.15 and 2.34 cycles per level-0 row against ceil(L / 8) = 2, because narrow coarse tiles
       each need a fresh fill of 134 rows that is bound by read latency (cost_rate_l16 at 200 cycles mean
       latency).
   * - Selection can lose a node result when the write port accepts under about 40 % of cycles.
     - Beliefs are never held back, so the four-slot result queue fills at L = 16, T = 4 with zigzags back to
       back when the write DMA is slow. An assertion in the selection checker flags the overflow.
   * - The store's read-modify-write delay line holds 16 K flops per engine.
     - The fakeregfile macros have a write mask, but the RAM wrapper does not offer one, so four slots per row
       are merged by read-modify-write.
   * - Cost pixel buffers use 0.7 Mbit and 96 macros per channel.
     - The budget was about 0.6 Mbit.
   * - A held boundary read blocks the reads queued behind it in the read DMA.
     - The scheduler waits for write responses before a tile imports, so a hold should not occur in normal
       runs.
   * - North and south export bursts can be one record long (3 to 17 beats).
     - The store sends north and south records alternately, and a burst closes when the side changes.
       Per-side staging in the boundary unit would merge them.
   * - The node-plane store misses 400 MHz by 558 ps in the synthesis timing report.
     - The failing path is the write address of the west and east record RAMs, shared by 64 macros, before
       buffering. The layout estimate of the same run meets the clock by 3 ps, with its latest path in the
       seed value stage. Registering a copy of the address per group of macros would fix it. No layout was
       run.
   * - The last burst of a post-pass region can be shorter than four beats.
     - Raw-map tails, guide-row tails and 4 KB splits.
   * - Mutant 15 (scheduler) is waived as equivalent without a proof.
     - update_count is cleared in the idle state before any job can start. Rows 8, 14 (register block) and 24
       (cost slot ring) survive their tests and are proved equivalent by make prove MUTANT=8, 14 and 24.
   * - CI takes longer than ten minutes.
     - .ci/run took 37 min 49 s on an 8-core machine (test 1641 s, the second simulator's selection 139 s,
       mutants 395 s). The Verilator builds of the top-level and engine testbenches took 1060 s and 1575 s,
       because the 64 lanes and the store's row-pair RAMs unroll into about 275 MB of generated C++.
   * - PE utilization on the hierarchical job is 79.50 %, below the target of 85 %.
     - Measured by make test SUITE=top TEST=top_util_hier (256x128, L = 64, T = 8, three levels, 200 cycles
       mean read latency). The same frame as a block-based job reaches 94.78 % (top_util_block). A tile
       waits for its imported records and seeds at the start of every outer iteration, and the coarse
       levels have only two tiles for two engines. The 1280x800 frame rate is not measured, because a
       1280x800 hierarchical job was not simulated.
   * - Unit builds for lint and synthesis use flat-port wrappers (rtl/dgv_*_flat.sv).
     - The synthesis tool and slang need flat ports at the top of a unit build. The wrappers are not part of
       rtl/dgv_top.f.
   * - The simulator warns that write_line (dgv_np_seq) and rem_q and quotient_q (dgv_select_div) have
       element 0 driven continuously and the others procedurally.
     - Writing different elements of an unpacked array from different processes is legal. The warnings were
       not removed.
   * - Coverage and the formal proofs are not in CI.
     - Every unit now runs at the top level, so both are due to join. A coverage build of the top-level
       testbench did not finish in two hours on a loaded machine, and make coverage over the unit suites
       (dma, sched, post, select, ram, regs) reaches 100 % lines and branches after written exclusions in
       every file except dgv_regs_check (97.3 % and 92.3 %) and dgv_pkg (sat16, only reached through the
       PE). make formal passes every proof but takes about 55 minutes run one after another. make pnr and
       the equivalence check were not run on the whole design, and make synth was run unit by unit only.
