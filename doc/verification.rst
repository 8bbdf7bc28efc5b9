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
                                        blend, the left edge, levels 0 to 3 and odd sizes, image reads
                                        against the census footprint, a one-cycle reset in mid-tile
pe         dv/unit/pe                   message outputs, norms and beliefs of 64 lanes against the
                                        model's node update, saturation, both pass directions
select     dv/unit/select               written maps against the model's selection
nodeplane  dv/unit/nodeplane            access order against textbook bipartite order, with the
                                        slot-liveness checker
engine     dv/unit/engine               store, PEs and selection against the model's tile sweep,
                                        bit-exact, and the zigzag period; tiles with imports, exports
                                        and seeds against the model's tile trace (OV = 0 and 4, edge
                                        tiles at L = 128, 2048-column north and south records, a
                                        seeded finer level)
boundary   dv/unit/boundary             every boundary read and write address against the scratch
                                        layout, every side combination, both parities, flush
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

The formal proofs join CI once their run time allows.

6.1 Coverage
------------

make coverage builds the unit and top-level testbenches with Verilator line, branch and user coverage, runs the
tests named in dv/coverage/units.select and dv/coverage/top.select, merges the data of every test and reports
it with dv/coverage/report.py. Lines and branches are counted in every file of rtl/dgv_top.f. The lines of
the bound checkers and cover modules are not counted, but their cover properties are reported. The memory
models behind the RAM wrappers are not counted, because they are not shipped. A branch is an if, else, case item or ?:
arm, and a line is hit when any point on it is hit.

Each unit is covered from its own testbench where it has one. The top-level selection adds a tile-based job,
because the engine's arbitration of the cost channel, the boundary unit and selection on the shared read and
write ports is reached only at the top level. The unit selection was chosen from the whole unit lists so that
it reaches every point that they reach, in about a tenth of their run time. Coverage builds are compiled
without C++ optimization, which makes the top-level and engine builds about four times faster and their tests
slower.

The report groups the files into the units listed below (dv/coverage/units.txt).

==========  ===================================================================================
unit        files
==========  ===================================================================================
shared      dgv_pkg, packages, interfaces, RAM wrappers, dgv_fifo, dgv_arb_rr, dgv_div_iter
regs        dgv_regs, dgv_regs_check
sched       dgv_sched, dgv_sched_grid
rdma        dgv_rdma
wdma        dgv_wdma
cost        dgv_cost, dgv_cost_*
pyramid     dgv_pyramid
store       dgv_nodeplane, dgv_np_*
msg_array   dgv_msg_array, dgv_pe, dgv_recip_rom
select      dgv_select, dgv_select_*
boundary    dgv_boundary, dgv_boundary_*
postfilter  dgv_postfilter, dgv_postfilter_read, dgv_median9, dgv_post_fifo, dgv_post_rob,
            dgv_post_writer
upsample    dgv_upsample, dgv_upsample_*, dgv_div_pipe
top         dgv_top, dgv_engine
==========  ===================================================================================

make coverage fails in any of these cases:

- a unit, or the design as a whole, is below 90 % of its lines or of its branches after exclusions
- a cover property is never hit and has no exclusion
- a test fails, or a test that passed leaves no coverage data
- a line of the coverage data cannot be read
- a file of rtl/dgv_top.f with procedural code has no coverage point, so no test built it
- a file of rtl/dgv_top.f is in no unit
- an exclusion has no reason, matches no point, or excludes a point that was hit

A test in dv/tests/known_fail.list that stops on its error writes no data. The report names it but does not
fail. The report also lists every file with its own figures and writes the missed lines, branches and cover
points to build/coverage/missed.txt.

6.1.1 Exclusions
................

Every exclusion is a line of dv/coverage/exclusions.txt with the file, the kind of point, the source text that
picks the line, and the reason. Exclusions cover the default items of state cases, which a reset state
register holding only listed states cannot reach, a wait that the data path rules out, and the if branches of
functions that end in a return, which Verilator 5.052 does not count although they are taken. A cover
property that cannot be hit in simulation would be waived the same way, and the report shows it as waived.
None is waived at present.

6.1.2 Results
.............

The figures below were measured by make coverage JOBS=1 on a shared eight-core machine, which passed.
Excluded lines and branches are not part of the totals.

==========  ======  =======  ========  ==========  ========  ==========
unit        lines   lines    branches  branches    excluded  excluded
                    hit                hit         lines     branches
==========  ======  =======  ========  ==========  ========  ==========
shared      69      95.7 %   36        97.2 %      0         0
regs        410     99.8 %   171       99.4 %      3         4
sched       291     100 %    91        100 %       2         2
rdma        69      100 %    24        100 %       0         0
wdma        124     100 %    42        100 %       0         0
cost        732     99.6 %   256       99.6 %      0         0
pyramid     193     100 %    57        100 %       0         0
store       1264    99.7 %   454       99.6 %      0         0
msg_array   259     100 %    154       100 %       0         0
select      536     100 %    185       100 %       6         3
boundary    594     99.3 %   257       98.4 %      2         1
postfilter  390     100 %    183       100 %       3         3
upsample    346     100 %    162       100 %       1         2
top         67      100 %    42        100 %       0         0
all units   5344    99.7 %   2114      99.6 %      17        15
==========  ======  =======  ========  ==========  ========  ==========

The points still missed are listed below.

==============================  ======================================================================
file and lines                  missed
==============================  ======================================================================
dgv_pkg 295 to 298              the clamps of sat16, a function that returns from its branches
dgv_cost_walk 302 to 305        the clamps of a function that returns from its branches
dgv_boundary_layout 115 to 118  tile_height_shift, a function that returns from its case items
dgv_regs_check 381 to 382       a multiply operand with bits above the product width
dgv_np_seq 285 to 286           flush_q in StateWait
dgv_np_hexp 119 to 120          load while an export side has not drained
dgv_np_vimp 143 to 144          take_last with no vertical record open
==============================  ======================================================================

Verilator 5.052 may leave the points of a function that returns from its branches at 0 although they run, so
the first three rows may be a limit of the counting rather than of the tests. They are not excluded, because
no run shows that they are taken.

Every one of the 73 cover properties is hit. Their counts are listed below.

========================  =======================  =======
cover point               file                        hits
========================  =======================  =======
c_longest_wait            dgv_arb_rr_checker.sv       7561
c_token_behind_full       dgv_fifo_checker.sv       224753
c_start_full_res          dgv_postfilter_cover.sv        3
c_start_half_res          dgv_postfilter_cover.sv        5
c_threshold_invalid       dgv_postfilter_cover.sv     2803
c_threshold_mixed         dgv_postfilter_cover.sv     2696
c_median_invalid_centre   dgv_postfilter_cover.sv     2273
c_median_invalid_result   dgv_postfilter_cover.sv      457
c_median_off              dgv_postfilter_cover.sv      674
c_output_credits_used     dgv_postfilter_cover.sv    32434
c_upsampler_stalled       dgv_postfilter_cover.sv    32781
c_request_stalled         dgv_postfilter_cover.sv       81
c_flush_busy              dgv_postfilter_cover.sv       18
c_flush_waits_for_writer  dgv_postfilter_cover.sv       16
c_hold_then_load          dgv_rdma_checker.sv           41
c_ar_backpressure         dgv_rdma_checker.sv          798
c_all_clients_request     dgv_rdma_cover.sv          26165
c_every_slot_busy         dgv_rdma_cover.sv          25441
c_ar_stalled              dgv_rdma_cover.sv           1204
c_hazard_hold             dgv_rdma_cover.sv           3979
c_slave_error             dgv_rdma_cover.sv            560
c_decode_error            dgv_rdma_cover.sv            498
c_flush_pending           dgv_rdma_cover.sv              6
c_idle_after_stop         dgv_rdma_cover.sv             14
c_reset_in_traffic        dgv_rdma_cover.sv              6
c_token_started           dgv_regs_checker.sv        19095
c_records_full            dgv_regs_checker.sv          281
c_both_engines_busy       dgv_sched_cover.sv         19888
c_issue_next_iteration    dgv_sched_cover.sv            37
c_next_level              dgv_sched_cover.sv            10
c_post_pass               dgv_sched_cover.sv          1997
c_read_error              dgv_sched_cover.sv             3
c_write_error             dgv_sched_cover.sv             3
c_abort                   dgv_sched_cover.sv             5
c_errors_together         dgv_sched_cover.sv             2
c_fault_in_post           dgv_sched_cover.sv             4
c_start_after_failure     dgv_sched_cover.sv             8
c_best_first              dgv_select_cover.sv       158471
c_best_last               dgv_select_cover.sv         2913
c_offset_negative         dgv_select_cover.sv        68110
c_offset_positive         dgv_select_cover.sv        93517
c_offset_whole            dgv_select_cover.sv        25737
c_invalid_node            dgv_select_cover.sv         9685
c_zero_margin             dgv_select_cover.sv       229804
c_confidence_saturated    dgv_select_cover.sv        98468
c_tile_maps               dgv_select_cover.sv           59
c_tile_raw                dgv_select_cover.sv           60
c_tile_seed               dgv_select_cover.sv           10
c_tile_no_output          dgv_select_cover.sv           24
c_node_waits_for_buffer   dgv_select_cover.sv          159
c_request_stalled         dgv_select_cover.sv       147568
c_data_stalled            dgv_select_cover.sv       146892
c_flush_busy              dgv_select_cover.sv            3
c_start_half_res          dgv_upsample_cover.sv          5
c_start_bypass            dgv_upsample_cover.sv          3
c_zero_weight_sum         dgv_upsample_cover.sv        404
c_output_credits_used     dgv_upsample_cover.sv       6041
c_request_stalled         dgv_upsample_cover.sv        719
c_flush_busy              dgv_upsample_cover.sv        409
c_flush_waits_for_writer  dgv_upsample_cover.sv        408
c_token_done              dgv_wdma_checker.sv          716
c_write_waits             dgv_wdma_checker.sv           12
c_w_token_last            dgv_wdma_checker.sv          720
c_all_clients_eligible    dgv_wdma_cover.sv           8150
c_table_full              dgv_wdma_cover.sv           6185
c_aw_stalled              dgv_wdma_cover.sv           1570
c_w_stalled               dgv_wdma_cover.sv           7933
c_read_interlock          dgv_wdma_cover.sv            119
c_slave_error             dgv_wdma_cover.sv             23
c_decode_error            dgv_wdma_cover.sv             20
c_flush_with_table        dgv_wdma_cover.sv           1117
c_idle_after_stop         dgv_wdma_cover.sv             12
c_reset_in_traffic        dgv_wdma_cover.sv             11
========================  =======================  =======

6.1.3 Run time
..............

make coverage JOBS=1 took 25 min 5 s of wall-clock time and 17 min 12 s of CPU time (990 s user, 42 s
system) on the shared eight-core machine at a load of about 28. The thirteen builds took 944 s, of which the
top level took 335 s and the engine 149 s, and the 31 tests took 559 s. With JOBS=2 or more, the top-level
and engine builds run at the same time, and the top-level build sets the shortest possible run time. The
whole unit lists would add about 5,000 s of tests, measured with the same builds.

6.2 Mutation
------------

Mutation testing uses one-line faults drawn once across the units from the RTL by dv/mutants/draw.sh, kept in
dv/mutants/mutants.tsv and applied to copies of the RTL. A unit's rows join CI (dv/mutants/ci_units.list) in the landing where its own tests first pass. A
surviving row that make prove MUTANT=id (dv/mutants/prove.sh, an equivalence proof by eqy) proves equivalent
is marked equivalent in the table and left out of CI.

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
dma_read   dgv_rdma beside dgv_wdma,    hazard hold before the AR load, no AR over    bounded,     pass    296 / 19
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
