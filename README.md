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
 AXI4 <==> dgv_rdma --+--> dgv_cost --> dgv_pyramid --> dgv_nodeplane <--> dgv_msg_array (64 PEs) --> dgv_select
                      |                                   ^    |                                          |
                      +--> dgv_boundary (imports, seeds) -'    |                                          |
      <==> dgv_wdma <-+--- dgv_boundary (exports) <------------'                                          |
                      +--- dgv_select (maps, seeds) <-------------------------------------------------------'
                      +--- dgv_postfilter, dgv_upsample (post-pass over the raw maps)
```

## Features

Working and tested, bit-exact against the C reference model (the top-level list is dv/tests/top.list, and
doc/known_issues.rst names the tests that do not pass yet):

- block-based belief propagation jobs end to end through both DMAs, the cost channel, both engines and
  selection, run at the top level from 64x32 to 2048x64 and at odd sizes, with overlap and edge tiles; the
  descriptor accepts every frame size from 64x32 to 2048x1280
- tile-based jobs with boundary records exchanged through the scratch area, and hierarchical jobs of one to
  four levels with seeded initial messages, at full and half resolution
- census windows 5x5, 7x7 and 9x7 with Hamming and truncated AD blend, L from 16 to 128, T even from 4 to 32
  with T · L at most 512
- spinning-message addressing on a sliding-bipartite window of T + 2 columns, 64 buffer-free PEs per engine,
  each with one recursion circuit per edge shared by both passes
- subpixel disparity in 12.4 fixed point, confidence, invalid marking at the left edge
- register block with descriptor checks and reason codes, four-entry queue, shadow set, completion records,
  interrupt, abort, and the error path for SLVERR and DECERR
- post-filter (uniqueness threshold, 3x3 median) and 2x joint bilateral upsampler, started by the
  scheduler after the final sweep

## Documents

| document | contents |
|---|---|
| doc/interface.rst | ports, registers, descriptor, memory formats, concurrent accesses |
| doc/specification.rst | algorithm arithmetic, units, engine, scheduling, performance |
| doc/verification.rst | reference model, testbenches, suites, targets |
| doc/design_review.rst | review findings and the tests that cover them |
| doc/known_issues.rst | open issues, missed targets, features not yet built |
| sw/dgv_regs.h | C register header |
| tools/README.rst | the tools that run each step and their versions |

## Building and testing

The test command is `make test`. Other targets are `make lint`, `make elab`, `make synth`, `make pnr`,
`make coverage`, `make formal`, `make mutants` and `make prove` (`make help` lists them). `.ci/run` installs
what it needs and runs lint, test, the tests of dv/tests/team_sim.select in the second simulator, elab and
the mutants of the units that have joined CI. The tools behind each step are described in tools/README.rst.

## Measured results

Every figure below names the make target that measured it. Synthesis figures are unit by unit at the slow
corner with a 2.5 ns clock, before layout.

| figure | value | target | measured by |
|---|---|---|---|
| non-occluded valid pixels within one disparity, 256x128, L = 64 (model) | 99.67 to 99.91 % block, 99.66 to 99.91 % tile, 99.72 to 99.86 % hierarchical | at least 95 % | `make -C dv/model accuracy` |
| fixed point more than one disparity from double precision (model) | 0 % | at most 1 % | `make -C dv/model accuracy` |
| zigzag period | 2L + 5 (133 cycles at L = 64) | 2L + 6 or less | `make test SUITE=engine` |
| cost channel, cycles per level-0 row at levels 0 to 2, 200 cycles read latency | 8.00 at L = 64, 16.00 at L = 128, 2.00 to 2.34 at L = 16 | ceil(L / 8) | `make test SUITE=cost` |
| non-occluded valid pixels within one disparity, 256x128 block job, L = 64 (RTL) | 99.8 % | at least 95 % | `make test SUITE=top TEST=top_accuracy_block` |
| non-occluded valid pixels within one disparity, 256x128 hierarchical job, L = 64 (RTL) | 99.9 % | at least 95 % | `make test SUITE=top TEST=top_accuracy_hier` |
| PE utilization, 256x128 hierarchical job, L = 64, T = 8, three levels, 200 cycles read latency | 79.50 % (missed, see doc/known_issues.rst) | at least 85 % | `make test SUITE=top TEST=top_util_hier` |
| PE utilization, 256x128 block job, L = 64, T = 8, 200 cycles read latency | 94.78 % | | `make test SUITE=top TEST=top_util_block` |
| read DMA, 16-beat bursts at 200 cycles latency | 1 beat per cycle | | `make test SUITE=dma` |
| worst slack, register block / scheduler | +256 ps / +235 ps | 0 | `make synth TOP=dgv_regs_flat` / `TOP=dgv_sched_flat` |
| worst slack, both DMAs | +458 ps | 0 | `make synth TOP=dgv_dma_flat` |
| worst slack, cost channel / pyramid | +146 ps / +83 ps | 0 | `make synth TOP=dgv_cost_flat` / `TOP=dgv_pyramid_flat` |
| worst slack, node-plane store (64 rows, 450 macros) | −558 ps before buffering, +3 ps in the layout estimate (missed, see doc/known_issues.rst) | 0 | `make synth TOP=dgv_nodeplane_flat` |
| worst slack, message array (64 PEs) | +141 ps | 0 | `make synth TOP=dgv_msg_array_flat` |
| worst slack, selection | +49 ps | 0 | `make synth TOP=dgv_select_flat` |
| worst slack, boundary unit | +51 ps | 0 | `make synth TOP=dgv_boundary_flat FILELIST=dv/unit/boundary/boundary_flat.f` |
| worst slack, post-filter / upsampler | +213 ps / +223 ps | 0 | `make synth TOP=dgv_postfilter_flat` / `TOP=dgv_upsample_flat` |

The 1280x800 frame rate has not been measured. Every one of the 54 top-level tests passes in Verilator. make formal proves the FIFO, arbiter, both DMAs and the register block
(dv/formal), and make coverage reaches 100 % of lines and branches of the control and post units after
written exclusions; neither runs in CI yet. Each synth target also takes the unit's FILELIST from
rtl/lint_builds.txt.
