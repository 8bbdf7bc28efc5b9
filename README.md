# Dungarvan-SDE stereo depth engine

Dungarvan-SDE turns a rectified 8-bit stereo pair of 64x32 to 2048x1280 pixels into a 16-bit subpixel
disparity map and an 8-bit confidence map by belief propagation over 16 to 128 disparities. It has a 128-bit
AXI4 master, a 32-bit AXI4-Lite slave for registers and job descriptors, and one level interrupt, and runs in
one clock at 400 MHz on ASAP7.

```
 AXI4-Lite --> dgv_regs --> dgv_sched --+--> engine 0 --+
 irq <-------'  queue,      levels,     +--> engine 1 --+
                shadow,     tiles,                      |
                checks      errors                      v
 AXI4 <==> dgv_rdma --+--> dgv_cost --> dgv_pyramid --> dgv_np_array (store, 64 PEs in 8 lane groups) --> dgv_select
                      |                                   ^    |                                                   |
                      +--> dgv_boundary (imports, seeds) -'    |                                                   |
      <==> dgv_wdma <-+--- dgv_boundary (exports) <------------'                                                   |
                      +--- dgv_select (maps, seeds) <----------------------------------------------------------------'
                      +--- dgv_postfilter, dgv_upsample (post-pass over the raw maps)
```

## Features

Working and tested, bit-exact against the C reference model (the top-level list is dv/tests/top.list, and
doc/known_issues.rst lists what is open):

- block-based belief propagation jobs end to end through both DMAs, the cost channel, both engines and
  selection, run at the top level from 64x32 to 2048x64 and at odd sizes, with overlap and edge tiles; the
  descriptor accepts every frame size from 64x32 to 2048x1280
- tile-based jobs with boundary records exchanged through the scratch area, and hierarchical jobs of one to
  four levels with seeded initial messages, at full and half resolution
- census windows 5x5, 7x7 and 9x7 with Hamming and truncated AD blend, L from 16 to 128, T even from 4 to 32
  with T · L at most 512
- spinning-message addressing on a sliding-bipartite window of T + 2 columns, 64 buffer-free PEs per engine,
  each with one recursion circuit per edge shared by both passes
- the store and the PEs of an engine built as one unit (dgv_np_array): a core beside a column of eight lane
  groups of eight rows, each group holding its rows' PEs, message banks, norms, cost RAMs, boundary records
  and seed expansion, reached through register chains of the same length for every group (ChainHops, 2 by
  default, tested at 1 and 2), with the first-pass copy of the north border edge in a unit of its own on
  top of the column
- tiles issued ahead of their release, so an engine prepares its next tile (costs, seeds) while the current
  one drains, and boundary exports staged per side into bursts of up to 16 beats
- an engine control per engine (dgv_engine_ctrl) with one command store read by every unit, the read and write request
  multiplexers, the write-order FIFO, the completion counters and a registered copy of the job descriptor,
  so that dgv_engine and dgv_top hold no logic of their own
- selection lends its result slots to the store as credits, so no write-port timing loses a node result;
  a read held behind a write in flight stops only its own read client
- subpixel disparity in 12.4 fixed point, confidence, invalid marking at the left edge
- register block with descriptor checks and reason codes, four-entry queue, shadow set, completion records,
  interrupt, abort, and the error path for SLVERR and DECERR, also while both engines hold unfinished tiles
- post-filter (uniqueness threshold, 3x3 median) and 2x joint bilateral upsampler, started by the
  scheduler after the final sweep

## Documents

| document | contents |
|---|---|
| doc/interface.rst | ports, registers, descriptor, memory formats, concurrent accesses |
| doc/specification.rst | algorithm arithmetic, units, engine, scheduling, performance and loss account |
| doc/verification.rst | reference model, testbenches, suites, coverage, mutants, proofs, build and CI time |
| doc/design_review.rst | review findings and the tests that cover them |
| doc/known_issues.rst | open issues, missed targets, features not yet built |
| sw/dgv_regs.h | C register header |
| tools/README.rst | the tools that run each step and their versions |

## Building and testing

The test command is `make test`. It runs the CI tests, those of dv/tests/ci.select and of
dv/coverage/*.select, in builds with coverage counters, one build per testbench, and `make coverage` checks
the coverage of that run. Between them they run every unit testbench, the engine at its default of two chain
hops and 40 of the 93 top-level tests, among them a test of every top-level corner case that
doc/verification.rst lists in section 8.2.1, the utilization measurement and two accuracy measurements.
`make regress` runs every test of every list: also the 53 top-level tests that do not run in CI, among them
the edge tiles that end in each lane group, the store at one chain hop, the engine at one and at 16 chain
hops, and the seven top-level tests that were shortened for CI, each also at its length before shortening
(doc/verification.rst, sections 8.4 and 8.9). `make test SUITE=<suite>` and `make test TEST=<test>` run a
whole list or one test of any list. Without SUITE, `make test` and `make regress` start with
`make -C dv/model check`, which runs the model's accuracy program on one seed of each scene kind and fails
when either accuracy target is missed, and the top-level accuracy tests fail when fewer than 95 % of
non-occluded valid pixels are within one disparity (doc/verification.rst, section 5).

`.ci/run` installs what it needs and runs seven steps: lint, test, the tests of dv/tests/team_sim.select in
the second simulator, elab (synthesis lint), coverage, formal and the mutants of the units that have joined
CI. It sizes its parallel jobs from the cores it is given. Outside CI, `make synth`, `make pnr`,
`make pnr-table`, `make equiv`, `make gate-sim`, `make gate-reset`, `make framerate` and `make prove` run
synthesis, layout, the equivalence check, the gate-level checks, the 1280x800 job and the mutant proofs
(`make help` lists every target). The tools behind each step are described in tools/README.rst. Synthesis
and layout take the unit wrappers in syn/.

From a clean clone of 2cd63cf, .ci/run passed every step on two cores (taskset -c 2,3, empty HOME, nothing
else running) in 104 min 57 s with 12,172 s of processor time on 2026-12-23: lint, the test step (173
tests), the second simulator (16 tests), elab, coverage, the mutants (79 rows of ten units) and formal (23
runs). That is over the 90 minutes that a two-core run may take. Every step, formal among them, took about
1.7 times the processor time of the earlier two-core run on ea08cc9, so the machine was slower on the day
(doc/verification.rst, section 8.2.10, and doc/known_issues.rst). make regress passed all 266 tests on
f59e68d, which holds the same RTL and tests. Finished builds delete their objects, so build/ stays under 4 GB.

## Measured results

Every figure below names the make target that measured it. Utilization and accuracy figures are from the
Verilator runs recorded in doc/verification.rst unless a simulator is named. The hierarchical utilization
and the coverage were measured in the two-core CI run of doc/verification.rst, section 8.2.10, the zigzag
period in make regress and the 1280x800 job on the release tree's RTL (commit a10675d), at the default of two
chain hops. The cost channel's rate and the block-based
utilization were measured before the store was built of lane groups and have not been measured since.

| figure | value | target | measured by |
|---|---|---|---|
| PE utilization, 256x128 hierarchical job, L = 64, T = 8, three levels, 200 cycles read latency | 87.94 % (403,462 cycles) | at least 85 % | `make test SUITE=top TEST=top_util_hier` |
| PE utilization, same frame as a block-based job | 94.82 % | | `make test SUITE=top TEST=top_util_block` |
| 1280x800 hierarchical job, L = 64, T = 8, three levels of eight full-plane iterations, 200 cycles read latency, maps checked | 12,458,604 cycles, 32.11 frames/s at 400 MHz (89.00 % utilization), in the second simulator | 30 frames/s | `make framerate-team-sim` |
| non-occluded valid pixels within one disparity, 256x128, L = 64 (model) | 99.67 to 99.91 % block, 99.66 to 99.91 % tile, 99.72 to 99.86 % hierarchical | at least 95 % | `make -C dv/model accuracy` |
| fixed point more than one disparity from double precision (model) | 0 % (no pixel in any of the 24 jobs, at most 0.0623 disparity apart) | at most 1 % | `make -C dv/model accuracy` |
| non-occluded valid pixels within one disparity, L = 64 (RTL), random-dot 256x128 block job / random-dot 256x128 hierarchical job / textured 128x64 hierarchical job | 99.88 % (35 of 30,265 missed) / 99.93 % (20 of 29,637 missed) / 99.32 % (48 of 7,101 missed) | at least 95 % | `make test TEST=top_accuracy_block` / `TEST=top_accuracy_hier` / `TEST=top_accuracy_hier_textured` |
| node-plane store of each engine, messages (both engines) | 2 Mbit (4 Mbit), 64 rows of two parity banks of 256 words of 64 bits, missed because a bank of 192 words overflows at L = 128, T = 4 | 1 Mbit (2 Mbit) | rtl/dgv_np_pkg.sv, macro count of `make synth TOP=dgv_np_group FILELIST=dv/unit/nodeplane/np_group.f` |
| node-plane store of each engine, costs (both engines) | 1 Mbit (2 Mbit), 32 row pairs of 128 words of 256 bits, missed because costs are kept at 16 bits for the coarse sums and the ring holds T + 3 columns | 256 Kbit (512 Kbit) | rtl/dgv_np_pkg.sv, macro count of `make synth TOP=dgv_np_group FILELIST=dv/unit/nodeplane/np_group.f` |
| zigzag period | 2L + 5 (133 cycles at L = 64) | 2L + 6 or less | `make test SUITE=engine` |
| cost channel, cycles per level-0 row at levels 0 to 2, 200 cycles read latency | 8.00 at L = 64, 16.00 at L = 128, 2.00 to 2.34 at L = 16 | ceil(L / 8) | `make test SUITE=cost` |
| read DMA, 16-beat bursts at 200 cycles latency | 1 beat per cycle | | `make test SUITE=dma` |
| line / branch coverage of every file of rtl/dgv_top.f, after written exclusions | 99.8 % / 99.7 % overall, every unit at 99.4 % / 98.5 % or more, 131 of 132 cover points hit and 1 waived | 90 % overall and per unit | `make coverage` |
| formal proofs (doc/verification.rst, section 7) | 23 runs pass in the CI run: the FIFO, arbiter, register, read DMA and hazard proofs and the write DMA's AW, table, response order, routing, accounting and W stream rules unbounded, and the write DMA's beat buffer accounting and no-gap rule and the scheduler proofs bounded at 12 to 64 cycles | every run decided | `make formal` |
| mutants (dv/mutants/mutants.tsv) | 98 rows over ten units: 79 killed, 7 proved equivalent, 2 waived, 10 that do not build; the 79 killed rows of all ten units run in CI | 30 rows, at most two waived | `make mutants`, `make mutants-ci`, `make prove` |

Synthesis runs at the slow corner with a 2.5 ns clock. Each unit figure is the worst setup slack of the timing
report before buffering, with the layout estimate of synthesis where the two differ. The whole design was
measured on commit f59e68d. The boundary unit and the scheduler were measured on commit 944b656, the upsampler
on 76db129 and the cost channel on ae1276b, and the current tree keeps the RTL of each. Selection was measured
on ea08cc9, and the pyramid, post-filter and engine control on commit 15af767, which holds the flush mask on
every unit's done. The lane group was measured on store commit 4ae0528, both DMAs on the RTL with the read
DMA's registered queue heads, and the register block on the RTL before those changes. Before the clock tree the constraints give the unit's clock and the clock of its ports
the same 150 ps latency, so their port timing in synthesis is unchanged. A unit synthesized alone has its
reset port off timing, because the port reaches every register of the unit without buffers and the unit's
layout times it. In dgv_top the rst_n pin drives only the 18 reset registers at the edges of the units, and
it is timed like every other input.

| unit | worst slack | measured by |
|---|---|---|
| whole design (2,462,366 cells, 501,726 registers, 690,543 µm²) | +19.5 ps before buffering, on the norm multiply of the PEs, and +43 ps in the layout estimate; rst_n meets with +1,975 ps at every reset register | `make synth` |
| register block (29,906 cells, 8,282 registers) | +303 ps, +363 ps in the layout estimate | `make synth TOP=dgv_regs_flat FILELIST=dv/unit/regs/regs_rtl.f` |
| scheduler (11,509 cells, 1,658 registers) | +332 ps, +426 ps in the layout estimate | `make synth TOP=dgv_sched_flat FILELIST=dv/unit/sched/sched_rtl.f` |
| engine control (5,035 cells) | +947 ps, +1,019 ps in the layout estimate | `make synth TOP=dgv_engine_ctrl_flat FILELIST=dv/unit/engine/engine_ctrl_flat.f` |
| both DMAs (58,754 cells, 15,247 registers) | +344 ps, +394 ps in the layout estimate | `make synth TOP=dgv_dma_flat FILELIST=dv/unit/rdma/dma_flat.f` |
| cost channel / pyramid | +149 ps, +273 ps in the layout estimate / +226 ps, +56 ps in the layout estimate | `make synth TOP=dgv_cost_flat FILELIST=dv/unit/cost/cost_rtl.f` / `TOP=dgv_pyramid_flat FILELIST=dv/unit/cost/pyramid_rtl.f` |
| lane group of the store and array (8 rows and their PEs, 95,596 cells, 17,240 registers, 58 macros, 1,303 signal pins) | +220 ps, +209 ps in the layout estimate | `make synth TOP=dgv_np_group FILELIST=dv/unit/nodeplane/np_group.f` |
| selection (190,506 cells, 56,090 registers) | +264 ps, +281 ps in the layout estimate | `make synth TOP=dgv_select_flat FILELIST=dv/unit/select/select_flat.f` |
| boundary unit (35,940 cells, 9,238 registers) | +115 ps, +89 ps in the layout estimate | `make synth TOP=dgv_boundary_flat FILELIST=dv/unit/boundary/boundary_flat.f` |
| post-filter / upsampler | +368 ps, +398 ps in the layout estimate / +202 ps, +303 ps in the layout estimate | `make synth TOP=dgv_postfilter_flat FILELIST=dv/unit/post/post_flat.f` / `TOP=dgv_upsample_flat FILELIST=dv/unit/post/post_flat.f` |

The layout runs unit by unit, because the design is far past 40,000 cells (syn/pnr_units.txt). Each unit's
ports are timed against a clock that reaches the neighbouring unit after 150 ps, and those of the store unit
against the clock at a register of its core, which follows the corner (syn/dgv_top.sdc). The units below
reached every net routed with no DRC violation and no negative slack at the WC and BC corners with those
constraints, and each routed netlist was proved equal to its RTL (`make equiv`). Slacks are in ps.
The dgv_regs_flat row was laid out again after the register block's descriptor check was changed to round
its scratch pages through a carry, and its routed netlist passes `make equiv UNIT=dgv_regs_flat`.
The dgv_dma_flat row was laid out again on the RTL with the read DMA's registered queue heads, and its
routed netlist passes `make equiv UNIT=dgv_dma_flat`.
The dgv_boundary_flat and dgv_sched_flat rows were laid out on commit 944b656, the dgv_upsample_flat row on
76db129, the dgv_cost_flat row on ae1276b and the dgv_select_flat row on ea08cc9. The dgv_pyramid_flat,
dgv_postfilter_flat and dgv_engine_ctrl_flat rows were laid out on commit 15af767. The current tree keeps the
RTL of every unit as it was laid out. The dgv_pe and dgv_np_group layouts were made
again on 15af767, which leaves both unchanged, and gave the same figures.

| unit | cells | macros | area, µm² | util. | setup WC | hold WC | setup BC | hold BC | DRC | unrouted |
|---|---|---|---|---|---|---|---|---|---|---|
| dgv_pe | 8,054 | 0 | 1,080 | 42.2 % | +635 | +67 | +1,360 | +21 | 0 | 0 |
| dgv_np_group | 82,414 | 66 | 49,741 | 54.2 % | +588 | +45 | +1,323 | +22 | 0 | 0 |
| dgv_regs_flat | 33,015 | 0 | 4,681 | 43.0 % | +735 | +53 | +1,220 | +24 | 0 | 0 |
| dgv_sched_flat | 8,802 | 0 | 1,173 | 17.3 % | +533 | +77 | +1,319 | +27 | 0 | 0 |
| dgv_dma_flat | 67,034 | 0 | 9,350 | 43.6 % | +1,252 | +25 | +1,387 | +34 | 0 | 0 |
| dgv_pyramid_flat | 37,294 | 0 | 5,258 | 42.9 % | +830 | +40 | +1,364 | +34 | 0 | 0 |
| dgv_select_flat | 218,563 | 0 | 31,880 | 43.3 % | +684 | +42 | +1,313 | +16 | 0 | 0 |
| dgv_boundary_flat | 41,095 | 8 | 8,004 | 42.5 % | +716 | +52 | +1,279 | +15 | 0 | 0 |
| dgv_postfilter_flat | 30,376 | 22 | 9,168 | 41.7 % | +601 | +45 | +1,345 | +17 | 0 | 0 |
| dgv_upsample_flat | 54,420 | 34 | 15,623 | 42.1 % | +489 | +44 | +1,379 | +14 | 0 | 0 |
| dgv_engine_ctrl_flat | 8,857 | 0 | 1,026 | 13.9 % | +1,256 | +48 | +1,373 | +22 | 0 | 0 |
| dgv_cost_flat | 147,683 | 96 | 44,465 | 37.4 % | +785 | +61 | +1,361 | +14 | 0 | 0 |

The store and the message array of an engine are built as eight lane groups beside a core
(doc/specification.rst, section 4.8). A lane group routes clean as a unit of its own (dgv_np_group above,
with its eight dgv_pe layouts and 58 register files as macros on a die of 206 by 458.6 µm). The unit of
groups and core places copies of that one group layout as hard blocks, as a column of two groups
(`make pnr UNIT=dgv_np_array16_flat`) and at the full 64 rows in two half-columns of four groups around the
core (`make pnr UNIT=dgv_np_array_flat`). The table below gives both. Each routes with no DRC violation, no
unrouted net and no negative slack at WC and BC, and each routed netlist passes `make equiv`.

| unit | cells | macros | area, µm² | setup WC | hold WC | setup BC | hold BC | DRC | unrouted |
|---|---|---|---|---|---|---|---|---|---|
| dgv_np_array16_flat (365 × 960 µm) | 101,656 | 26 | 204,474 | +362 | +37 | +1,296 | +37 | 0 | 0 |
| dgv_np_array_flat (634 × 1,895 µm) | 167,591 | 32 | 778,858 | +253 | +18 | +1,108 | +23 | 0 | 0 |

These layouts were made on commit 15af767, in which the sequencer's done is masked by the flush, and the
current tree keeps that RTL of the store. The worst setup path at 64 rows runs from group 4 to group 3 across
the core's strip, and at 16 rows from a tile register of the sequencer to the export stream of the core. The
least hold slack at 64 rows, 18 ps at WC, is on the path from a cost input port to the core's cost write
register. doc/verification.rst, section 8.7, lists every run with its time.

The table is printed by `make pnr-table` after `make pnr UNIT=<unit>`. The synthesized netlist of dgv_top
runs a 64x32 block job bit-exact to the model (`make gate-sim`), and, started from unknown values, leaves
reset with every valid, ready and interrupt output known (`make gate-reset`).

## Release status

This is release 1.0 with the corrections of design review cases T4, T5 and C4. Every feature of the list
above is built and tested at the top level, bit-exact against the model, CI passes, make regress passes every
test of every list, and doc/known_issues.rst lists no data corruption or hang. The store and the message
array are built as eight lane groups beside a core, each group reached through ChainHops registers, its reset
among them. One group layout routes clean and is proved equal to its RTL, and the unit of groups and core
routes clean at 16 and 64 rows and is proved equal to its RTL. The first-pass copy of the north border edge
is held once per engine, above the column. Every unit reports no tile done while a flush is high (case T4),
rst_n is taken into a register in front of each unit and is timed from the pin (case C4), and every unit
changed by these routes clean again and is proved equal to its RTL. The whole design meets 400 MHz in
synthesis before buffering and in the layout estimate, and its netlist passes the gate-level checks.
Every row of the mutant table is killed, proved equivalent, waived with a reason (two rows) or does not build.

top_tile_edge_groups found a store fault in the release candidate: the store lost the west records of the
next tile when it took their last beat in the cycle of that tile's promotion. The record control now keeps
that beat (doc/design_review.rst, case T1), and top_tile_edge_groups, the store's directed test
nodeplane_promote_west_t4_l16 and the random tests of edge tiles ending in every lane group and row pass.

The engines and dgv_top have not been laid out whole, the node-plane store holds twice the required messages
and four times the required costs, CI takes more processor time than its aim and took 105 minutes on two
cores, and the other open items are listed in doc/known_issues.rst with their figures.
