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
   * - Tile-based and hierarchical jobs are not built in the RTL.
     - The store has no boundary import or export path and the pyramid unit no seed expansion yet, so these
       jobs are accepted and run but their maps differ from the model (the store's checker flags the
       commands). The reference model, the register checks, the scratch layout and the scheduler's level,
       outer-iteration and dependency loops cover them. top_tile_k2_ov0, top_tile_k3_ov6, top_hier_k2,
       top_hier_max_cost, top_half_res_hier, top_random_all, top_accuracy_hier and top_util_hier are known
       failures.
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
   * - The last burst of a post-pass region can be shorter than four beats.
     - Raw-map tails, guide-row tails and 4 KB splits.
   * - Mutant 15 (scheduler) is waived as equivalent without a proof.
     - update_count is cleared in the idle state before any job can start. Rows 8, 14 (register block) and 24
       (cost slot ring) survive their tests and are proved equivalent by make prove MUTANT=8, 14 and 24.
   * - CI takes longer than ten minutes.
     - The Verilator build of the top-level testbench took 735 s on a loaded machine, and every test also
       runs in the team simulator.
   * - PE utilization on a hierarchical job and the 1280x800 frame rate are not measured.
     - The utilization target is for a hierarchical job, which is not built. top_util_hier runs (82.71 % in
       the team simulator) but its maps differ from the model, so the figure does not count.
   * - Unit builds for lint and synthesis use flat-port wrappers (rtl/dgv_*_flat.sv).
     - The synthesis tool and slang need flat ports at the top of a unit build. The wrappers are not part of
       rtl/dgv_top.f.
   * - The simulator warns that write_line (dgv_np_seq) and rem_q and quotient_q (dgv_select_div) have
       element 0 driven continuously and the others procedurally.
     - Writing different elements of an unpacked array from different processes is legal. The warnings were
       not removed.
   * - Coverage, formal proofs, the remaining mutants, make pnr and the equivalence check are not in CI.
     - They join once every unit runs at the top level. make pnr and the equivalence check were not run on
       the whole design, and make synth was run unit by unit only.
