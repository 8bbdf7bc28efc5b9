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
                         runs), random ready and valid on every channel, a ready rate of its own for AW
                         and W, write responses to the scratch area held for a set range of cycles,
                         reordering across IDs, SLVERR and DECERR injection by address window or
                         transaction count, protocol assertions, a scoreboard that checks every scratch
                         read against the last write of that line, and a flag on every read that
                         overlaps a write whose B response has not been sent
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
ram        dv/unit/ram                  RAM wrappers at flop and macro sizes against a reference array,
                                        with random write masks of whole words, fields and bytes
dma        dv/unit/rdma, dv/unit/wdma   every byte read and written, 16 bursts in flight, hazard hold,
                                        another client's reads finishing while a read is held, the
                                        held read issued after its write's B response, errors, stop
                                        and idle, reset in mid-traffic
regs       dv/unit/regs                 register map, W1C, interrupt, every reason code against the
                                        model, queue full, five jobs without completion reads, abort,
                                        reset in mid-access
sched      dv/unit/sched                tile sequence against an independent grid, both engines, error
                                        path with a queued job, abort
cost       dv/unit/cost                 every cost beat against the model for each census window, the
                                        blend, the left edge, levels 0 to 3 and odd sizes, image reads
                                        against the census footprint, a one-cycle reset in mid-tile
pe         dv/unit/pe                   message outputs, norms and beliefs of 64 lanes against the
                                        model's node update, saturation, both pass directions
select     dv/unit/select               written maps against the model's selection, zigzags started
                                        against credits, a write port that takes 10 % of cycles
nodeplane  dv/unit/nodeplane            access order against textbook bipartite order, with the
                                        slot-liveness checker, which also requires every bank write
                                        mask to equal the slots that the zigzag writes
engine     dv/unit/engine               store, PEs and selection against the model's tile sweep,
                                        bit-exact, and the zigzag period; tiles with imports, exports
                                        and seeds against the model's tile trace (OV = 0 and 4, edge
                                        tiles at L = 128, 2048-column north and south records, a
                                        seeded finer level), a write port that takes 10 % of cycles
                                        at L = 16 and T = 4
boundary   dv/unit/boundary             every boundary read and write address against the scratch
                                        layout, every side combination, both parities, flush
post       dv/unit/post                 post-filter and upsampler against the model
model      dv/model                     the model's DPI functions under the simulator
top        dv/tb                        whole jobs bit-exact against the model, errors, abort, queue,
                                        rejections, reset, accuracy and utilization, a slow write
                                        port and held export write responses (section 4.1)
=========  ===========================  =============================================================

4.1 Write-port stress
---------------------

The top-level tests below load the write side. At L = 16 and T = 4 the zigzags of a 64-row tile run
back to back, so selection produces results at its highest rate. Both engines run in every test, and the
maps are checked bit-identical to the model. The memory settings are plusargs of the AXI4 memory
(MEM_WREADY, MEM_WR_LAT, MEM_HOLD_MIN and MEM_HOLD_MAX), which the tests set when none is given.

========================  =========================================  =======================================
test                      job                                        memory
========================  =========================================  =======================================
top_write_pressure_block  block-based, 64x64, TW = 32, L = 16,       AW and W ready on 10 % of cycles,
                          T = 4                                      write responses after 200 to 600
                                                                     cycles
top_write_pressure_tile   tile-based, the same frame, K = 2          the same
top_held_exports          tile-based, 128x96, TW = 48, OV = 4,       every scratch write response held for
                          K = 3, L = 16, T = 4                       2000 to 5000 cycles
========================  =========================================  =======================================

The job of top_held_exports has no post-pass, so every scratch write is a boundary export. Write
responses return in order, so a held export also holds every write behind it. A job that stops making
progress ends at the watchdog of its completion record.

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

The cost channel sends a column pair row by row, and level 1 of a step reads the new pair, so a zigzag can
wait for costs in a narrow tile. The engine test measures such a period from the cycle in which the store
took the last cost beat of the zigzag's own columns, when that beat came after the previous zigzag
started. A store that refused one of those beats during the wait gets no such allowance.

6 Sign-off checks
=================

make lint runs Verilator with -Wall and slang on the shipped build and on the unit builds listed in
rtl/lint_builds.txt, with every waiver and its reason in rtl/lint_waivers.vlt. make elab runs the synthesis
tool's design checks, which refuse latches, combinational loops and undriven or multiply driven nets. These
three run in CI through .ci/run.

make coverage builds every testbench with line and cover-property coverage and reports lines and branches
per RTL file from the raw coverage data (dv/coverage/report.py). It fails below 90 % in any file, on any
missed cover point, and on an exclusion in dv/coverage/exclusions.txt that has no reason, matches nothing or
was hit. The test plan's cover points are cover properties in dgv_<unit>_cover.sv, bound like the checkers
and listed in rtl/dgv_checkers.f. dv/coverage/units.select and dv/coverage/top_block.select name the tests of
the unit suites and of the block-based top level.

Coverage and the formal proofs join CI once their run time allows.

6.1 Mutation testing
--------------------

One-line faults are drawn from the RTL by dv/mutants/draw.sh with a fixed seed, kept in dv/mutants/mutants.tsv
and applied to copies of the RTL, each run against the test named in its row. The script classes every drawn
line as control (conditions, case labels, single-bit decisions, counters, and state, handshake, address and
enable names) or datapath (other arithmetic and data muxing) and records the class. With -s it draws a share
per unit, half from each class, and with -c from one class only. Later draws add rows and skip lines already
in the table. A row whose fault fails the Verilator width check stays in the table as no build and is left
out of CI.

make mutants [MUTANT=id] runs rows and records their results, and make prove MUTANT=id (dv/mutants/prove.sh,
an equivalence proof by eqy with one setup per module in dv/mutants/eqy) marks a survivor equivalent. Where a
later test of the unit kills a survivor of its drawn test, a comment line of the table names that test, and
the row runs it. A build error or a wall-clock time-out is never a kill, but the testbench's cycle watchdog
is. A unit's rows join CI (dv/mutants/ci_units.list) once every one of them that builds is killed or proved
equivalent, and make mutants-ci then runs the killed rows of those units and fails unless each is killed
again.

The table below gives the state of each unit after make mutants and make prove. Row 15 is waived as
equivalent without a proof, because update_count is cleared in the idle state before any job can start.

=========  ==========================================  ====  ======  ======  ======  ========  =====  =====
unit       RTL files                                   rows  killed  proved  waived  survived  no     in CI
                                                                                               build
=========  ==========================================  ====  ======  ======  ======  ========  =====  =====
sched      dgv_sched                                   7     6       0       1       0         0      yes
regs       dgv_regs                                    4     2       2       0       0         0      yes
dma        dgv_wdma                                    3     3       0       0       0         0      yes
cost       dgv_pyramid, dgv_cost_slots, dgv_cost_tile  10    9       1       0       0         0      yes
post       dgv_postfilter*, dgv_median9,               9     7       1       0       0         1      yes
           dgv_upsample*
nodeplane  dgv_nodeplane, dgv_np_*                     4     2       0       0       2         0      no
pe         dgv_pe, dgv_msg_array                       6     4       0       0       0         2      yes
select     dgv_select*                                 7     2       1       0       0         4      yes
boundary   dgv_boundary*                               5     4       0       0       0         1      yes
=========  ==========================================  ====  ======  ======  ======  ========  =====  =====

Rows 32 and 33 of the node-plane store survive every nodeplane test. They change the launch gate and the
normalization capture of the north and south exports, and the nodeplane testbench gives every tile side
SideZero and holds the export ready high, so no such record is formed. The exports are checked against the
model in the engine and top-level suites, and the nodeplane rows stay out of CI until a nodeplane test kills
them.

Most rows that do not build take the constant operator to the bound of a part-select or the width of a cast.
Four of the five datapath rows of selection are such rows, so its datapath is tested by row 53 alone, which
is equivalent.

make mutants-ci MUTANT_JOBS=3 killed all 37 rows of the eight units in CI in 801 s on a shared eight-core
machine. The 17 rows of the post, pe, select and boundary units alone took 200 s, measured with
dv/mutants/ci_units.list cut to those units.

7 Formal proofs
===============

The ordering, ownership and progress rules of the control units, which simulation checks least easily, are also
proved with SymbiYosys. make formal runs every proof in dv/formal through dv/formal/run.sh and fails unless each
one passes. A proof that ends undecided, or an induction that does not close, counts as a failure. Each proof
reads the RTL and its bound checkers through the read_slang front end of Yosys, so the properties proved are the
concurrent assertions of the rtl/dgv_*_checker.sv files that also run in both simulators. A harness in
dv/formal instantiates the unit at a small size and drives its inputs freely within the environment rules of
section 7.3.

7.1 Proofs
----------

The proofs and their last results are listed below. Every proof has a cover run beside it, which must reach each
cover statement of the unit's checker within the depth of the proof, so that a proof cannot pass because its
assumptions exclude the interesting behaviour. Times are the wall-clock seconds of the proof and of its cover
run on a shared eight-core machine.

=========  ===========================  ============================================  ===========  ======  ==========
proof      unit and size                properties                                    kind         result  time, s
=========  ===========================  ============================================  ===========  ======  ==========
fifo       dgv_fifo, 4 words of 4 bits  handshake rules, count, flags and pointers,   unbounded,   pass    7 / 4
                                        a tracked word kept, in order and intact      k-induction
arb_rr     dgv_arb_rr, 5 requesters     one-hot grant to a requester, a waiting       unbounded,   pass    9 / 5
                                        requester granted within 4 taken grants       PDR
dma_read   dgv_rdma beside dgv_wdma,    hazard hold of the client loaded, no AR over  bounded,     pass    1593 / 192
           2 clients each               an issued write, AR held and stable under     depth 16
                                        backpressure, AR fields, IDs and page, R
                                        routing, error and idle
dma_write  dgv_wdma beside dgv_rdma,    responses in request order and one for each   bounded,     pass    532 / 126
           2 clients each               request, AW and W held and stable, W beats    depth 12
                                        of each burst matching AWLEN, no AW over a
                                        waiting read, error and idle
regs       dgv_regs with a stand-in     AXI4-Lite responses held, one response for    bounded,     pass    1854 / 401
           descriptor check             each request, jobs started in submit order    depth 30
                                        with their own descriptor, a job taken from
                                        the queue only with a record free (R10), no
                                        record lost, abort and interrupt
=========  ===========================  ============================================  ===========  ======  ==========

The FIFO and arbiter proofs cover every reachable state. With a grant taken in every cycle, the arbiter bound
means that a waiting requester is granted within four cycles. The DMA and register proofs are bounded and cover
every behaviour of the first 16, 12 or 30 cycles after reset. Longer sequences, such as a full write table of 16
entries, are left to the unit tests. The FIFOs and arbiters inside the DMAs and the register block keep only
their handshake rules in those proofs, because their own proofs cover the rest.

7.2 Tracked items
-----------------

Ordering and loss are checked on one item at a time. The checker records a tracked item as it enters and counts
the items ahead of it. It asserts that the item stays inside while any are ahead, and that the item is the one
that leaves when none are. A FIFO word, a write request and its response, an AW burst and its W beats, and a
submitted job are tracked this way. In a proof the prover chooses the item, so the property holds for every
item. In simulation the checker tracks each item that enters while none is tracked. A dropped item shows up as
a wrong item at its place, so a loss is found when a later item leaves within the depth of the proof.

7.3 Environment
---------------

The checker assertions that describe a unit's neighbours become assumptions in the proofs. They are the client
request rules (a_request_aligned, a_request_beats, a_request_page and a_request_stable), the flush rule
(a_flush_with_stop), the AXI slave rules (a_r_id_known, a_r_last and a_b_expected) and the scheduler rule
a_done_running. The rules that the harnesses add are listed below.

================  ===========================================================================================
harness           added rules
================  ===========================================================================================
all               Reset comes in the first cycle and may come again at any time.
dgv_fifo_formal   No push meets a full FIFO and no pop an empty one.
dgv_dma_formal    Inputs are quiet in the first cycle after reset, because the checkers start one cycle
                  later. Addresses stay in the lowest two 4 KB pages, and data bits above bit 7 are tied to
                  zero. Each write client sends requests of one length and marks the last beat of each. A
                  write response comes only after its AW and its last W beat. Write flush is held until the
                  write DMA is idle, and no beats are sent meanwhile.
dgv_regs_formal   AXI4-Lite valid and payload are held until ready. Writes go to CTRL, COMP_POP, INT_STATUS,
                  INT_ENABLE and JOB_ID, reads to STATUS, COMP_ID and JOB_ID, and either may go to one
                  unmapped word.
================  ===========================================================================================

The register proof reads dv/formal/dgv_regs_check.sv in place of the descriptor check. It answers each check
with any reason code after 1 to 6 cycles, which covers every answer of the real check but not its latency, so
the bound of 256 cycles (a_check_bound) is checked in simulation only.

7.4 Limits of the prover front end
----------------------------------

The read_slang front end takes a concurrent assertion only as a clocked Boolean expression with an optional
disable condition and $past. The checkers are written in that subset. Every property names its clock and its
disable condition, implications use the ``->`` operator, and ``|=>``, ``##n``, $stable and $onehot0 are written
out with $past and plain expressions. Note that the front end ignores a default disable iff without a warning,
which would let a property fire in reset. A property cannot index a memory, so tables inside a checker are
packed. An anyconst attribute acts as anyseq, so a value held over a whole run is a harness input with an
assumption that it does not change. Two-cycle properties also require the middle cycle out of reset, because the
simulators evaluate the disable condition at different times.

The queue-based checks of dgv_wdma_checker (a_data_last, a_done_order and a_wlast) and the longest-check report
of dgv_regs_checker use queues or a final block, which the prover cannot read. They run in simulation only, and
the tracked-item properties a_token_done, a_done_expected and a_w_token_last stand in for them in the proofs.
