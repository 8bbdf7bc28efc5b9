================================================
Dungarvan-SDE Stereo Depth Engine: Verification
================================================

1 Approach
==========

The block has one transaction-level reference model, written in C from the design specification and the
interface specification without reference to the RTL. Its fixed-point mode follows the specification bit for
bit. Its double-precision mode runs the same algorithm with real arithmetic and no saturation and serves the
accuracy targets. Expected values in every test come from the model over DPI or from an independent
reference in the testbench, never from the design. Where the model and the RTL disagree, the specification
decides which is corrected.

The top-level testbench drives dgv_top through its flat ports with an AXI4-Lite driver and a behavioural
AXI4 memory. The hardest units also have testbenches of their own. Every testbench is self-checking, runs in
Verilator and in the team simulator with assertions on and a random initial state, and ends with a cycle
watchdog failure if it stalls.

2 Reference model
=================

The model (dv/model) runs a job from a register image and two images to the final maps. Within a tile it runs
textbook bipartite BP on full ping-pong message arrays in natural order, with the tile, level and seed rules
of the specification. It covers block-based, tile-based and hierarchical jobs, overlap, half resolution with
upsampling, and the post-filter. It also decodes and checks descriptors, gives the reason code and the
required scratch size, and exposes single node updates, single selections, data costs and per-tile
messages and beliefs for the unit tests. Its own checks (make -C dv/model check) work small cases by hand and
test properties such as independence of the pass direction and the tiling of the plane by tile cores.

The scene generator builds random-dot, textured, flat and noise scenes with piecewise-planar ground truth and
occlusion masks from a fixed seed, so no scene file is stored.

2.1 Tile trace
--------------

A test can trace one tile sweep inside a whole-job run. It calls dgv_dpi_trace_select(level, outer_iter,
tile_col, tile_row) before dgv_dpi_run, with the outer iteration counted from 1 and the tile by its column and
row in the level's tile grid. The selection holds for every later run until the next call. After the run the
functions below describe that sweep. Each returns −1 for an argument out of range or when the job did not run
the sweep, and values are 16-bit two's complement.

==================================  ==========================================================================
function                            result
==================================  ==========================================================================
dgv_dpi_trace_found()               1 when the last run ran the selected sweep
dgv_dpi_trace_tile(field)           0 x0, 1 y0, 2 cols, 3 rows, 4 to 7 the source of the north, east, south
                                    and west side (0 SideZero, 1 SideInit, 2 SideImport), 8 seeded
dgv_dpi_trace_import(side, pos, i)  the value that the sweep used on that border edge, i from 0 to L − 1 the
                                    values and i = L the norm, the initial message on a SideInit side and 0 on
                                    a SideZero side
dgv_dpi_trace_export(side, pos, i)  the record that the tile exports on that side, same indexing, 0 for a side
                                    without an export (the last outer iteration exports nothing)
dgv_dpi_trace_seed(px, py)          the parent seed map entry at level + 1 coordinates, −1 when not seeded
dgv_dpi_trace_belief(x, y, d)       belief of a tile node at level coordinates, from its last update in the sweep
dgv_dpi_trace_cost(x, y, d)         data cost that the sweep used at a tile node
==================================  ==========================================================================

Sides are in edge order (0 north, 1 east, 2 south, 3 west). The position along a side is the tile-local row
on the east and west sides and the tile-local column on the north and south sides, which is also the position
of the record in the scratch area. The functions are declared in dv/model/dgv_model.h.

2.2 Boundary buffers
--------------------

After a run the model gives the contents that the job leaves in its scratch boundary buffers. The buffers of
one level and parity hold the exports of the last outer iteration of that parity that exported. The functions
are listed below.

=======================================================================  ====================================
function                                                                 result
=======================================================================  ====================================
dgv_dpi_boundary_region(level, parity, horizontal)                       byte offset of the region from the
                                                                         scratch base, −1 when there is none
dgv_dpi_seed_region(regs, level)                                         byte offset of the seed map of a
                                                                         parent level, −1 when there is none
dgv_dpi_boundary_shape(level, horizontal, what)                          0 borders, 1 tiles along a border,
                                                                         2 records per tile (H(l) or TW(l)),
                                                                         3 record bytes R
dgv_dpi_boundary_value(level, parity, horizontal, b, tile, dir, pos, i)  value i of the record (0 to 65535),
                                                                         −1 when the job never writes it
=======================================================================  ====================================

3 Testbench components
======================

The components of the top-level testbench are listed below.

=======================  ==================================================================================
component                function
=======================  ==================================================================================
AXI4 memory              sparse memory with random latency (mean settable, 200 cycles for throughput
                         runs), random ready and valid on every channel, reordering across IDs, SLVERR and
                         DECERR injection by address window or transaction count, protocol assertions, a
                         scoreboard that checks every scratch read against the last write of that line,
                         and a flag on every read that overlaps a write whose B response has not been sent
boundary scoreboard      at the end of a tile-based or hierarchical job, compares every boundary record
                         in the scratch area with the model's and prints the first that differ by level,
                         parity, border, tile, direction, position and value index
AXI4-Lite driver         register reads and writes with strobes and response checks
map scoreboard           compares every pixel of both maps with the model and prints the first mismatches,
                         and checks guard bytes around the maps
watchdog                 a cycle bound per job derived from its size
=======================  ==================================================================================

4 Test suites
=============

Tests are listed in dv/tests/<suite>.list, one line per test with its testbench, file list, C sources, seed
and plusargs. make test runs every list, make test SUITE=<suite> one list. A test named in
dv/tests/known_fail.list still runs and is reported, but does not fail the run, and each such test has a line
in the known-issues list. The suites are listed below.

=========  ===========================  =============================================================
suite      testbench                    checks
=========  ===========================  =============================================================
ram        dv/unit/ram                  RAM wrappers at flop and macro sizes against a reference array
dma        dv/unit/rdma, dv/unit/wdma   every byte read and written, 16 bursts in flight, hazard hold,
                                        errors, stop and idle, reset in mid-traffic
regs       dv/unit/regs                 register map, W1C, interrupt, every reason code against the
                                        model, queue full, five jobs without completion reads, abort,
                                        reset in mid-access
sched      dv/unit/sched                tile sequence against an independent grid, both engines, error
                                        path with a queued job, abort
cost       dv/unit/cost                 every cost beat against the model for each census window, the
                                        blend, the left edge, levels 0 to 3 and odd sizes
pe         dv/unit/pe                   message outputs, norms and beliefs of 64 lanes against the
                                        model's node update, saturation, both pass directions
select     dv/unit/select               written maps against the model's selection
nodeplane  dv/unit/nodeplane            access order against textbook bipartite order, with the
                                        slot-liveness checker
engine     dv/unit/engine               store, PEs and selection against the model's tile sweep,
                                        bit-exact, and the zigzag period
post       dv/unit/post                 post-filter and upsampler against the model
model      dv/model                     the model's DPI functions under the simulator
top        dv/tb                        whole jobs bit-exact against the model, errors, abort, queue,
                                        rejections, reset, accuracy and utilization
=========  ===========================  =============================================================

5 Targets and measurements
==========================

The measurements of the stated targets and the targets that they are compared with are listed below. Each
figure in the README names the make target that measured it.

=====================================  =========================  ==========================================
target                                 limit                      measured by
=====================================  =========================  ==========================================
PE utilization, hierarchical job,      at least 85 %              top test on the completion record
256x128, L = 64, 200 cycles latency
accuracy on synthetic scenes           at least 95 % within one   model accuracy program and top test
                                       disparity
fixed point against double precision   at most 1 % of pixels      model accuracy program
                                       more than one disparity
                                       apart
zigzag period                          2L + 6 cycles or less      PE and engine tests
=====================================  =========================  ==========================================

6 Sign-off checks
=================

make lint runs Verilator with -Wall and slang on the shipped build and on the unit builds listed in
rtl/lint_builds.txt, with every waiver and its reason in rtl/lint_waivers.vlt. make elab runs the synthesis
tool's design checks, which refuse latches, combinational loops and undriven or multiply driven nets. These
three run in CI through .ci/run.

Coverage (make coverage, 90 % of lines and branches), formal proofs and the full mutant set join CI once
every unit runs at the top level. Mutation testing uses one-line faults drawn once across the units from the
RTL by dv/mutants/draw.sh, kept in dv/mutants/mutants.tsv and applied to copies of the RTL. A unit's rows join
CI (dv/mutants/ci_units.list) in the landing where its own tests first pass.
