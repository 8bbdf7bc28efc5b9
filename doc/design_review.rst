=================================================
Dungarvan-SDE Stereo Depth Engine: Design Review
=================================================

1 Findings
==========

The plan was reviewed before design work by reviewers who had no part in it and worked concrete cases
through it. A second review of the plan added cases S1 to S3. Every finding below was checked against the
plan, and its fix is part of the design specification. The table gives the failing case, its severity, the
fix, and the test or run that covers it.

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
     - slot-liveness checker bound to the store in every test that instantiates it (nodeplane, engine);
       engine tests at (T, L) = (8, 64), (4, 128), (32, 16)
   * - R2
     - tile-based, two tiles with OV = 0: a node writes its outgoing message into the import entry and
       reads it back as the neighbour's message in the next outer iteration
     - data corruption
     - imports are read-only for the sweep, exports go to a separate buffer
     - not yet run (tile-based jobs are not built)
   * - R3
     - hierarchical, N = 2, K = 2: seeds expanded only at the first sweep, so the second sweep starts from
       stale messages
     - data corruption
     - the seeded initial message fills the interior at every sweep of a seeded level
     - model self-check; RTL not yet run (hierarchical jobs are not built)
   * - R4
     - half-resolution hierarchical job with N = 2: level 1 started unseeded, so level 2 was wasted
     - missed target
     - finest level f; every level below f + N − 1 is seeded
     - model self-check; RTL not yet run
   * - R5
     - block reset alone with reads in flight, then a submit in the first cycle: stale R beats and B
       responses are taken for the new job
     - data corruption, hang
     - the block reset is also the reset of both AXI interfaces; nothing from before reset is delivered
     - top-level reset test with the memory model reset together, then a submit in the first cycle after
       reset
   * - R6
     - hierarchical, N = 4, 1280x800, OV = 16: level 3 has a tile pitch of 0 and never completes
     - hang
     - OV below half of H(l) and TW(l) at every level run, else reason OVERLAP
     - register-block unit test of the rejection and its code
   * - R7
     - L = 64, T = 8, level 1: 67 right census codes per row at 8 per cycle take 1,152 cycles per step
       against 1,056
     - missed target
     - 16 census codes per cycle; the cost channel runs ahead into the next sweep
     - cost-unit cycle count per row
   * - R8
     - level 2 with 1 to 3 beat strided bursts: 16 bursts in flight cover only 195 cycles of latency
     - missed target
     - pixel buffers hold 64-byte row chunks, so image reads are four beats or more
     - throughput test with the memory at 200 cycles mean read latency
   * - R9
     - the next zigzag needs norms formed after the previous zigzag's last disparity, and the truncation
       inside the recursion makes a 3.1 ns path
     - missed target
     - zigzag period of 2L + 6 or less, truncation outside the loop
     - PE and engine tests measure the period; synthesis of the message array
   * - R10
     - one running and four queued jobs finish before software reads a record, and one is lost
     - minor
     - a job starts only when a completion record is free
     - register-block unit test and top-level test with five jobs and no completion reads
   * - R11
     - software rewrites the upsampler LUTs for a queued job while a half-resolution job runs
     - data corruption
     - the LUTs are part of the descriptor
     - not yet run (the upsampler is not built)
   * - S1
     - L = 128, T = 4, front F = 7, even row: positions 2 and 6 share the odd parity bank and are both
       live, needing 256 words in a bank of 192
     - data corruption
     - 256 four-slot words per parity bank, 2 Mbit of messages per engine
     - nodeplane unit test and engine test at (4, 128) with the slot-liveness checker
   * - S2
     - four-level job with the 9x7 census: 8-bit coarse sums saturate at every disparity, every disparity
       ties and the finer level is seeded towards zero
     - missed target (quality)
     - coarse sums kept at full width and saturated at 32767; wide coarse costs use the idle row banks
     - model self-check of the pyramid; cost-unit test at levels 1 to 3
   * - S3
     - 116 rows, H = 64, OV = 8: a tile at every pitch gives a third tile with an empty core, rows 112 to
       115 are never written
     - data corruption
     - tile count 1 when the size fits, else ceil((S − OV) / (Z − OV)), so the last tile exceeds OV
     - model self-check of the tile grid; scheduler unit test of that case
