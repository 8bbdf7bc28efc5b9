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
                         transaction count, every write response held on a test's request, protocol
                         assertions, a scoreboard that checks every scratch read against the last write
                         of that line, a flag on every read that overlaps a write whose B response
                         has not been sent, a set number of responses let through while the rest
                         are held, and a mode of fixed latency with reads returned in order
                         (MEM_FIXED_LAT, MEM_IN_ORDER)
boundary scoreboard      at the end of a tile-based or hierarchical job, compares every boundary record
                         in the scratch area with the model's and prints the first that differ by level,
                         parity, border, tile, direction, position and value index
AXI4-Lite driver         register reads and writes with strobes and response checks
map scoreboard           compares every pixel of both maps with the model and prints the first mismatches,
                         and checks guard bytes around the maps
watchdog                 a cycle bound per job derived from its size
tile command count       the tile commands that each engine has taken, the cycles in which one is
                         offered and not taken, and those withdrawn untaken, read from the engines' tile
                         interfaces inside dgv_top, and the cycles in which the scheduler has a tile
                         ready while no engine has room, read from the scheduler signals of the loss
                         account (RTL runs only)
top wrapper              dgv_tb_top_wrap, dgv_top wired to the AXI4 and AXI4-Lite interfaces, shared by
                         tb_top and the gate-level reset bench tb_gate_reset
ports in reset           every AXI valid and ready output low from the first edge at which rst_n is low
                         up to and including the first edge at which it is high again (Interface,
                         section 3)
=======================  ==================================================================================

The reset registers in front of the units power up with unknown values and take rst_n at the first edge,
the store clears the reset chains of its lane groups at the second, and the store checker sees the core
ChainHops + 1 cycles late. tb_top therefore switches every assertion on only after edge ChainHops + 4 of
the run, and in Verilator it restarts the coverage counts at the same edge, so that the exclusions of
unreachable state defaults (section 6.1.1) hold for the counted cycles. The power-up cycles are checked on the gate netlist by tb_gate_reset (make gate-reset). With the
shortest initial reset of the tests (four edges) and ChainHops 2, the first edge at which the units run
after it is not checked. Every later reset is checked from its first edge.

4 Test suites
=============

Tests are listed in dv/tests/<suite>.list, one line per test with its testbench, file list, C sources, seed
and plusargs. make test runs the CI selection of dv/tests/ci.select, make regress every list and make test
SUITE=<suite> one whole list (section 8.2). A test named in
dv/tests/known_fail.list still runs and is reported, but does not fail the run, and each such test has a line
in the known-issues list. The suites are listed below.

=========  ===========================  =============================================================
suite      testbench                    checks
=========  ===========================  =============================================================
ram        dv/unit/ram                  RAM wrappers at flop and macro sizes against a reference array,
                                        with random write masks of whole words, fields and bytes
dma        dv/unit/rdma, dv/unit/wdma   every byte read and written, 16 bursts in flight, hazard hold,
                                        another client's reads finishing while a read is held, the
                                        held read issued after its write's B response, a read loaded
                                        into its head register in the cycle its write enters the
                                        table and held from its first cycle, one client issuing an AR
                                        in every cycle, errors, stop and idle, reset in mid-traffic
regs       dv/unit/regs                 register map, W1C, interrupt, every reason code against the
                                        model, queue full, five jobs without completion reads, abort,
                                        reset in mid-access
sched      dv/unit/sched                tile sequence against an independent grid, both engines, error
                                        path with a queued job, abort
cost       dv/unit/cost                 every cost beat against the model for each census window, the
                                        blend, the left edge, levels 0 to 3 and odd sizes, image reads
                                        against the census footprint, a one-cycle reset in mid-tile
pe         dv/unit/pe                   message outputs, norms and beliefs of 64 lanes against the
                                        model's node update, saturation, both pass directions, the
                                        norm at its 16-bit limits (section 4.5)
select     dv/unit/select               written maps against the model's selection, zigzags started
                                        against credits, a write port that takes 10 % of cycles, a
                                        one-cycle reset just after a zigzag with final nodes
nodeplane  dv/unit/nodeplane            access order against textbook bipartite order, with the
                                        slot-liveness checker, which also requires every bank write
                                        mask to equal the slots that the zigzag writes, and tiles
                                        with neighbours, their imports and every export beat under
                                        a dropped export ready (section 4.2)
engine     dv/unit/engine               store, PEs and selection against the model's tile sweep,
                                        bit-exact, and the zigzag period; tiles with imports, exports
                                        and seeds against the model's tile trace (OV = 0 and 4, edge
                                        tiles at L = 128, 2048-column north and south records, a
                                        seeded finer level), a write port that takes 10 % of cycles
                                        at L = 16 and T = 4, a flush while the store holds an export
                                        beat (section 4.4), coarse costs of 1024 or more, cost-bound
                                        zigzags and tiles taken back to back (section 4.6)
boundary   dv/unit/boundary             every boundary read and write address against the scratch
                                        layout, every side combination, both parities, flush, no
                                        access before the tile's release, export burst lengths
post       dv/unit/post                 post-filter and upsampler against the model
model      dv/model                     the model's DPI functions under the simulator
top        dv/tb                        whole jobs bit-exact against the model, errors, abort, queue,
                                        rejections, reset, also while the lanes hold beats
                                        (top_reset_zigzag), accuracy and utilization, a slow write
                                        port and held export write responses (section 4.1), an error
                                        or abort while both engines hold tiles and a further tile
                                        waits for them (section 4.3), an error, abort or reset at
                                        a tile's edge, also at 16 register hops (section 4.3),
                                        aborts in a tile's last zigzags, and edge tiles ending in
                                        each lane group and at each row of a group, fixed and at
                                        random, with one and two register hops to the lane groups
                                        (section 4.6)
top_long   dv/tb                        the seven shortened top-level tests at their lengths before
                                        shortening, and two at an intermediate length, in make
                                        regress only (section 8.9)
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
top_request_mux           tile-based, 128x64, TW = 32, K = 3,        AR, AW and W shut for 150 to 600
                          L = 16, T = 4                              cycles at a time and then open for 1
                                                                     to 80 cycles, reads and writes apart,
                                                                     every scratch write response held for
                                                                     1000 to 3000 cycles
========================  =========================================  =======================================

The job of top_held_exports has no post-pass, so every scratch write is a boundary export. Write
responses return in order, so a held export also holds every write behind it. A job that stops making
progress ends at the watchdog of its completion record.

In top_request_mux the cost channel and the boundary unit of an engine wait together at its read request
mux while AR is shut, and selection and the boundary exports at its write request mux while AW and W are
shut. A monitor in the testbench watches the client side of all four muxes. When both clients ask, the
grant must go to the client not taken last, and a request that waits must keep its valid, address, beats
and tag until it is taken, except across a flush. The test fails when both clients of the read muxes asked
in fewer than 200 cycles, summed over both engines, or both clients of the write muxes in none. A tile
either exports or writes maps, so the write clients ask together only when the exports of one tile still
wait as the next tile on the same engine writes its first results, which happens in a few cycles per job.
The monitor reads the muxes inside the engine, so the test runs on the RTL only.

4.2 Node-plane boundary exchange
--------------------------------

The nodeplane testbench drives dgv_np_array with the groups' PEs replaced. Its build lists a stand-in
of dgv_np_lanes (tb_nodeplane_lanes.sv) that returns the behavioural PE's write-back and norms to each group,
and the behavioural PE sees the lanes of all groups through one dgv_pe_if. The store's checker is bound to
dgv_np_array through dgv_np_array_checker, which delays the core's signals by ChainHops + 1 cycles to the
groups' time. The same checker asserts that adjacent groups hold the same beat at stage 4 and at the
write-back, that no group result reaches the core while the store is idle, and that no group is busy then.
It also asserts that no group has a drain word and a belief for the same cycle of its exit bus, and that the
beliefs' beat fields formed by the core equal those of the lanes of group 0. The stand-in lanes give no
beliefs, so the fields are compared in the engine and top-level tests, once the lanes have given a belief.
Every belief beat must carry the zigzag fields of its zigzag's first beat (a_belief_info_held). While a
group is in reset, no port of the store may be ready and the store may not report idle (a_reset_closed).
A lane edge that takes its norm from the capture register or the ring must take it from a zigzag whose node
in that lane had that edge inside the tile (a_norm_source). The checker follows the capture, ring writes and
prefetch reads of every group with a record, per lane and side, of whether the node that formed the norm had
a neighbour in the tile there. Every group must also capture each second-pass write-back beat, write a west
record beat at the end of each group of eight values in the pass direction and the east beat a cycle later,
and take records and sender norms only on a side that does not carry zero (a_record_control), and the tile
constants at a group's port may change only while the group is idle and no beat reaches it (a_tile_held).
These rules are assumptions of the proof of mutant row 81 (section 6.2).
The checks across the core and the groups start when the core reports the groups out of reset with their
idle bits returned (groups_ready), because a group leaves reset ChainHops cycles after the core.
dgv_np_north_copy_checker, also bound to dgv_np_array, asserts that the north copy holds the beat of group 0,
writes and reads in the cycles of group 0's south copy and reads, for every second-pass beat that the PEs do
not bypass, a word that the first pass of the same zigzag has written.

The export scenario of the nodeplane testbench (+scenario=export) runs tiles of a tile-based job that have
neighbours. It holds inner tiles, tiles on the edges and corners of their level, tiles of levels 0 to 4, last
tiles of two and three columns, a 200-column tile with north and south records only, and two tiles that write
outputs and therefore import without exporting. A tile at the first outer iteration takes SideInit on every
side with a neighbour, and a tile at a later one takes SideImport, as the scheduler gives them. A tile that
breaks the tile width, tile height or overlap rules (interface, section 4.2) is left out of the run, so a
large overlap runs fewer tiles.

Every value that enters a tile across its border is a tag of its receiver, edge and disparity, and the
behavioural PE checks it in the first pass of every update of a border node, on an edge that must not be
marked zero. The testbench takes the export beats in command order and checks each one against the sender of
the design specification's section 2.5: the final message of its last update (iteration T − 1 or T by its
colour), its norm, zero padding, the position, the beat index and the last flag. The cost and import streams
pause before a given share of their beats. The export ready is low in a given share of cycles, and in one cycle
in 4000 a hold of up to a given length begins. With +done_hold the ready is also held low for a given number of
cycles from the done of every exporting tile, so that the next tile reaches its final levels while records of
the tile before are still unsent. With +flush_export two flushes run ahead of the other tiles, one 3000 cycles
after the command of a tile that imports and one 30000 cycles after that of a short tile, which at T = 4 and
in the hold of a slow ready finds the tile done and its records unsent. With +flush_held=N the second flush
comes instead once N export beats of the short tile have been taken and the next one is offered. The ready is
then held low from six cycles before the flush until the flush ends, so the flush meets a beat not yet taken.
Nothing of a flushed tile may leave the store after the flush, and the store's checker asserts the hold,
flush and reset rules of the export stream (design specification, section 4.6) in every run. +trace_exports
prints the cycle of every export beat. The tests are listed below.

=============================  ====  ====  ====  ======  =========  ============  ============
test                           T     L     OV    pauses  ready low  hold up to    done hold
=============================  ====  ====  ====  ======  =========  ============  ============
nodeplane_export_t8_l64        8     64    0     10 %    30 %       2000 cycles   none
nodeplane_export_t4_l128       4     128   4     0       50 %       400 cycles    none
nodeplane_export_t32_l16       32    16    2     20 %    20 %       5000 cycles   none
nodeplane_export_t6_l85        6     85    2     30 %    70 %       none          none
nodeplane_export_t16_l32       16    32    6     0       10 %       1000 cycles   none
nodeplane_export_t30_l17       30    17    4     5 %     90 %       none          none
nodeplane_export_t10_l51       10    51    0     0       0          10000 cycles  none
nodeplane_export_hold_t32_l16  32    16    0     0       0          5000 cycles   none
nodeplane_export_hold_t16_l32  16    32    2     0       20 %       3000 cycles   none
nodeplane_export_done_t8_l64   8     64    2     0       20 %       none          3000 cycles
nodeplane_export_done_t4_l16   4     16    0     0       0          none          2000 cycles
nodeplane_export_flush_t8_l64  8     64    0     0       90 %       none          none
nodeplane_export_flush_t4_l16  4     16    2     10 %    0          none          3000 cycles
=============================  ====  ====  ====  ======  =========  ============  ============

The scenario has no seeded tile. The engine suite checks seeded tiles against the model.

The testbench's cycle watchdog ends a run after 4,000,000 cycles unless +watchdog=N gives another count.
nodeplane_export_watchdog_t4_l16 is nodeplane_export_done_t4_l16 with a watchdog of 150,000 cycles, about
2.4 times the 61,600 cycles of that test, so that a store whose export order stalls is stopped by the
watchdog within seconds.

The store reports idle, and a tile or a flush ends, only when every group has returned its idle bit
(design specification, section 4.8.4). With +idle_hold=N the testbench forces the idle bit of group 5, as it
reaches the core from the return chain, low once the store has been busy for 2 · ChainHops + 4 cycles. It
releases the bit when the sequencer has waited on it for N cycles in its wait or flush state with the drain
count run out. While the bit is held, the store must neither pulse done nor return to idle, and the run
fails unless at least one held tile end or flush ends after the release. The tests are listed below.

=================================  ==========================================  ==========  ==========
test                               scenario                                    hold        held ends
=================================  ==========================================  ==========  ==========
nodeplane_idle_hold_t8_l32         flush, T = 8, L = 32, 10 % pauses           300 cycles  4
nodeplane_idle_hold_export_t4_l16  export with +flush_export, T = 4, L = 16,   300 cycles  16
                                   OV = 2
=================================  ==========================================  ==========  ==========

The store takes the west records of the accepted next tile once the sweep has left column 0, and that tile
starts with its west side loaded when their last beat came before its promotion or in the promotion cycle
(design specification, section 4.6). nodeplane_promote_west_t4_l16 (+scenario=promote_west, T = 4, L = 16,
OV = 4) runs three tiles of a 100x183 frame at TW = 48 in the second outer iteration, (88, 0) of 12 by 64,
(44, 60) of 48 by 64 and (44, 120) of 48 by 63, each importing on every side with a neighbour. The
testbench holds the last west beat of the second tile until the sequencer promotes that tile, so the store
takes it in the promotion cycle, and the run fails unless that happens at least once. On the RTL before the
fix of design review case T1 the second tile started with its west side not loaded, and the store's checker
stopped the run at 3,453,750 ps with an import beat of no tile, the failure that top_tile_edge_groups showed
(make test SUITE=nodeplane TEST=nodeplane_promote_west_t4_l16 on a copy of the tree without the fix). It
fails in the same way on the RTL before the lane group took its index as a port and shared its exit bus, so
those two changes did not make the fault but moved the timing of top_tile_edge_groups onto it.

The store's checker asserts the same rule directly (a_next_west_loaded in dgv_nodeplane_checker). It
counts the west beats of each tile as the import stream takes them, against the tile's rows and record
beats, and a done with a tile behind it marks that tile's promotion in the cycle before. When every west
beat of the promoted tile had been taken by then, its west side must be loaded in the cycle after the done.
East records wait for the promotion, so the checker has no such rule for the east side. On the same copy of
the tree without the fix, a_next_west_loaded stops the run at 2,973,750 ps (make test SUITE=nodeplane
TEST=nodeplane_promote_west_t4_l16). The same simulation with a higher error limit goes on to the import beat
of no tile at 3,453,750 ps, 192 cycles later.

4.3 Errors and aborts with both engines holding tiles
-----------------------------------------------------

In these top-level tests the AXI4 memory holds every write response from the submit on, so no tile of the
job can finish (design specification, section 5). The testbench waits until each engine has taken two tile
commands, the most that an engine holds, and until writes of the job wait for their responses. Each engine
then holds two unfinished tiles, and in the tile-based job the tiles of the second outer iteration are not
yet released. The error or the abort comes at that point, and the write responses are released after a
random wait of up to 500 cycles after an error and of 100 to 2000 cycles after an abort. The tests are
listed below. Every job is 32 rows high with L = 16 and T = 4, and a second job of the same kind is queued
behind the first, on the same scratch area where the job has one.

======================  ====================================  ==================================================
test                    job                                   event
======================  ====================================  ==================================================
top_held_export_error   tile-based, 64x32, TW = 32, K = 2     SLVERR on the first write into the scratch area,
                                                              a boundary export
top_held_map_error      block-based, 128x32, TW = 32          DECERR on the first write into the disparity map
top_held_read_error     tile-based, 64x32, TW = 32, K = 2     SLVERR on a beat of the first read burst after
                                                              both engines are full
top_held_abort          tile-based, 64x32, TW = 32, K = 2     CTRL.ABORT
top_flush_points        eight jobs of 128x64, K = 2, with a   SLVERR or CTRL.ABORT during a cost fill, a pyramid
                        tile-based job of 96x48 queued        sum, a boundary import and an export, each once
                        behind each                           with either event
top_held_command_abort  tile-based, 96x32, TW = 32, K = 2,    CTRL.ABORT while a tile waits for a full engine
                        six tile commands
top_held_command_error  the same                              SLVERR on the first write into the scratch area,
                                                              given while a tile waits for a full engine
======================  ====================================  ==================================================

The failed job must end with WRITE_ERROR, READ_ERROR or ABORTED in its record, with INT_STATUS.DONE and
ERROR set and the interrupt high while they are enabled, and low once they are cleared. While the write
responses are held after an error, STATUS must show the job running, the second job queued and no record.
While the responses of an aborted job are held, STATUS must show the abort in progress, an empty queue and no record, ABORT_DONE must stay clear,
and a SUBMIT is rejected with ABORTING. At ABORT_DONE no read or write may be outstanding, and no burst may
follow in the next 1000 cycles. The memory flags every byte written outside the maps and scratch area of
the jobs still pending, from the abort on outside those of the aborted job alone, and the guard bytes around
the failed job's maps must be unwritten. The queued job after an error, and a new job after the abort, must
then run bit-exact against the model, boundary records included. The design specification gives no cycle
bound for the drain (section 6), so the tests require only that it ends within the job's watchdog bound, and
each prints the cycles from the release of the responses to the record or to ABORT_DONE. A job set by
plusargs must have at least four tile commands, or the engines are never both full. The tile command count
reads signals inside dgv_top, so these tests run on the RTL only.

top_held_command_abort and top_held_command_error run a job of three tiles in a row with two outer iterations.
Once each engine holds two tiles, the middle tile of the second iteration is ready and neither engine has room
for it, so the scheduler holds it. The testbench counts the cycles in which the scheduler has a tile ready
while no engine has room, from the scheduler signals that the loss account reads, and fails unless that is the
case when the event comes, 20 to 1000 cycles after both engines are full. In top_held_command_error the memory
injects the SLVERR into the job's first scratch write, which is the oldest write that it holds, and at the
event lets that response through alone while every other response stays held. Both tests release the other
responses 100 to 2000 cycles after the event. No tile command may be taken from the event until then, and
after an abort none until 1000 cycles after ABORT_DONE. The commands taken from the event to the end of the
test must be exactly the six of the job that runs next, so a command of the failed job taken in the cycle in
which the drain ends is counted. The tile interfaces do not show the held tile, because in these runs the
scheduler offered a command only to an engine with room.

Both tests passed on 2026-12-21 with make test SUITE=top, top_held_command_abort with seed 78 in 7.1 s of
processor time and top_held_command_error with seed 79 in 6.5 s. The simulator that make test built was then
run directly with five more seeds for each, the abort with seeds 101 to 105 and the error with seeds 201 to
205, and every run passed in 4.7 to 6.9 s. In all twelve runs the scheduler had a tile ready and no engine
room in every cycle from both engines being full to the event, 383 to 995 cycles, in which no command was
offered and left untaken. No command was withdrawn after the event, and the job after it took exactly its own
six tile commands and matched the model in all 3,072 pixels and 128 boundary records. The failed job ended 46
to 53 cycles after the held responses were released. top_held_command_abort also passed in the team
simulator (make test with SIM set to it, tools/README.rst) in 78.1 s, as did top_held_abort in 66.3 s.

top_flush_points holds no write response. It ends each job at a point of a tile found from the memory
traffic, so the flush of the cost channel, the pyramid unit and the boundary unit meets each of them busy.
The points are listed below.

=========  ==================================================  =============================================
point      job                                                 error, or the burst that the abort waits for
=========  ==================================================  =============================================
cost       tile-based, TW = 32                                 first read of the two middle rows of the right
                                                               image
pyramid    hierarchical, N = 3, TW = 64, 32 and 32             the 2nd to 12th read burst of the job, while
                                                               the coarsest tile is summed
import     tile-based, TW = 32, no post-pass                   first scratch read, always an import
export     tile-based, TW = 32, no post-pass                   first scratch write, always an export
=========  ==================================================  =============================================

Each failed job must end with READ_ERROR, WRITE_ERROR or ABORTED and leave its guard bytes unwritten. After
an error the queued job runs. After an abort the queued job gets no record, no burst is outstanding at
ABORT_DONE, and the discarded job then runs as a new one. Every job that runs to its end must match the
model bit-exact.

The four tests below end a job at the edge of a tile, where a unit may finish or start a tile in the first
cycle of the flush or of the reset. The memory gives every R and B response a fixed latency and returns them
in order, with AR, AW and W always ready and R and B valid as soon as they are due, and the register bus runs
without gaps, so every copy of a job runs to the same cycle. Each point is one job, followed by a fresh copy of
the same job that must match the model bit-exact. The points are swept over a window, so that the tests still
reach the case when the timing of the block moves by a few cycles. The jobs are 64x32 of two tiles (TW = 32,
one tile for each engine) or 64x40 of three tiles, all with L = 16, T = 4 and the 5x5 census.

========================  ======================================  ================================================
test                      job and memory latency                  event at each point
========================  ======================================  ================================================
top_flush_error_tile_end  block-based 64x32, latency 4            SLVERR on write response n of the job, counted
                                                                  from 1, for n = 488 to the job's last (512)
top_abort_block_release   64x32, block-based, tile-based          CTRL.ABORT written 0 to 15 cycles after the
                          (K = 2) and hierarchical (N = 2, TW =   SUBMIT's write response
                          32 and 16, K = 2), latency 1
top_abort_tile_end        block-based 64x32, latency 1            CTRL.ABORT written 0 to 28 cycles before the
                                                                  cycle in which the record of a clean first run
                                                                  raised the interrupt
top_reset_export          tile-based 64x40, TW = 32, OV = 2,      rst_n low for one cycle every 20 cycles from
                          K = 2, latency 1                        3,180 to 3,440 cycles after the SUBMIT's write
                                                                  response, and for 2, 4, 10 and 20 cycles at
                                                                  3,200, 3,280, 3,340 and 3,420
========================  ======================================  ================================================

The first three tests check the flush (design specification, section 6). It discards every issued tile in
every unit of both engines, and no unit may report a tile done or take a command while the flush is high,
which the checkers of selection and the boundary unit assert (a_flush_refuses). The failed job must end with
WRITE_ERROR (interface, section 7.3) or ABORTED. In top_abort_tile_end a copy that ended before the abort
arrived must carry OK and match the model, and top_abort_block_release accepts a job that was discarded from
the queue without a record. top_reset_export checks that no export beat is offered after a reset
(a_export_reset of the store checker) and that STATUS, INT_STATUS, INT_ENABLE, REJECT_CODE, COMP_ID and every
descriptor register read 0 after it (interface, section 3). Its 14 one-cycle points cover the end of the first
outer iteration, in which the tiles export their boundary records. The plusargs ERR_FIRST, ERR_LAST,
ABORT_FIRST, ABORT_LAST, RESET_FIRST, RESET_LAST, RESET_STEP and MEM_LAT move the windows and the latency.
Each test also runs at the specification's limit of 16 chain hops, as <test>_hops16 with dv/tb/top_hops16.f.

All eight tests failed on the RTL of the release (afe78ae), before the flush mask on every unit's done and
the store checker's rules in one time base (design review, cases T4 and T5). Each run stops at the first
failed assertion, so the later points of its sweep did not run there. The table
below gives the first failed assertion with its simulation time, the point, and the processor time of the
run, from make test SELECT=<a file naming the eight tests> JOBS=2 in Verilator.

===============================  ====  ====  ==============================================  ===============  =====
test                             seed  hops  first failed assertion                          point            cpu s
===============================  ====  ====  ==============================================  ===============  =====
top_flush_error_tile_end         92    2     a_flush_refuses, selection of engine 0, at      response 505     34.3
                                             312,168,750 ps
top_flush_error_tile_end_hops16  96    16    the same, at 314,871,250 ps                     response 505     34.9
top_abort_block_release          93    2     a_flush_refuses, boundary unit of engine 0, at  block-based, 9   11.1
                                             84,861,250 ps                                   cycles after
top_abort_block_release_hops16   97    16    the same, at 85,268,750 ps                      block-based, 9   10.4
                                                                                             cycles after
top_abort_tile_end               94    2     a_flush_refuses, selection of engine 1, at      10 cycles        19.4
                                             191,766,250 ps                                  before the end
top_abort_tile_end_hops16        98    16    the same, at 192,798,750 ps                     10 cycles        24.8
                                                                                             before the end
top_reset_export                 95    2     a_export_reset, store of engine 1, at           3,240 cycles,    10.9
                                             110,701,250 ps                                  one cycle
top_reset_export_hops16          99    16    a_export_reset, store of engine 0, at           3,260 cycles,    14.5
                                             139,483,750 ps                                  one cycle
===============================  ====  ====  ==============================================  ===============  =====

Every point before the failing one passed, with its failed job ending in the expected status and the job
after it bit-exact. The clean first run of top_abort_tile_end raised the interrupt 3,263 cycles after the
SUBMIT response at ChainHops = 2 and 3,291 at 16, and the block-based job has 512 write responses at both.
In the clean first run of top_reset_export the export bursts of the first outer iteration were accepted 3,266
to 3,503 cycles after the SUBMIT response at ChainHops = 2 and 3,294 to 3,514 at 16.

On the RTL with both fixes (ea6e2de) every point of all eight tests passed, in make test SELECT=<a file
naming the eight tests> JOBS=4 in Verilator, with the following processor times.

===============================  ======
test                             cpu s
===============================  ======
top_flush_error_tile_end         42.1
top_flush_error_tile_end_hops16  44.6
top_abort_block_release          81.6
top_abort_block_release_hops16   83.9
top_abort_tile_end               51.2
top_abort_tile_end_hops16        50.4
top_reset_export                 55.3
top_reset_export_hops16          54.6
===============================  ======

4.4 Engine flush with a held export beat
----------------------------------------

In engine_export_flush the middle tile of tile_ov4 (T = 8, L = 64, OV = 4, first of two outer iterations)
starts with the export ready low, as the boundary unit holds it when its writes do not drain. The records
back up behind the first export beat, and 2000 cycles after that beat is offered the store and selection
are flushed together while the tile still runs. The drivers of the tile stop at the flush, and the zigzags
already launched must end. Once the flush ends the ready returns, and no export beat may be offered in the
next 200 cycles. The same tile then runs again in full, followed by its second outer iteration, and both are
checked against the model's tile trace with every export beat.

4.5 PE norm saturation
----------------------

The norm is the mean of the outgoing messages formed with RECIP(L), saturated to 16 bits (design
specification, section 2.3). Where L · RECIP(L) = 2^18, which holds for L = 16, 64 and 128, the mean of
16-bit messages is exact and never passes the limits, so the clamp can only be reached at a range for which
RECIP(L) is rounded up. The clamp is passed at the top for L · RECIP(L) − 2^18 of 9 or more, and at the bottom
for 1 or more. With +norm_clamp=L the testbench runs four directed zigzags at range L, one for each limit and
pass direction. Lanes 0 to 31 have every outgoing message at the limit, and lanes 32 to 63 step the messages
away from it one lane at a time. Each is followed by a random zigzag that takes its norms. The testbench
recomputes the mean from the model's messages and RECIP(L), and with +norm_reach=beyond requires it outside
the 16-bit range in at least 32 lane edges at each limit. With +norm_reach=bound it requires the mean at the
limit in at least 32 lane edges and never beyond it. The tests are listed below.

==================  =====  ====================  ===============
test                L      L · RECIP(L) − 2^18   requirement
==================  =====  ====================  ===============
pe_norm_clamp_l16   16     0                     bound
pe_norm_clamp_l64   64     0                     bound
pe_norm_clamp_l128  128    0                     bound
pe_norm_clamp_l23   23     10                    beyond
pe_norm_clamp_l67   67     27                    beyond
pe_norm_clamp_l126  126    62                    beyond
==================  =====  ====================  ===============

4.6 Lane-group tests
--------------------

The store and the message array of an engine are built as a column of lane groups of eight rows beside a
shared core. Every stream from the core to the groups travels a register chain whose hop count is a
parameter, and the split changes no arithmetic, update order or memory format, so every result stays
bit-exact to the model. The tests of this section aim at the faults of rows R12 to R16 of the design review:
a group edge that takes a neighbour's beat a cycle late, a coarse cost joined from two rows or two beats, a
south edge row that reads a stale border copy, a cost-bound zigzag that reads a row's old cost word, and a
group output that arrives after a tile switch, flush or abort. They run on the lane-group RTL.

Each engine test checks every node update of its tiles and the final beliefs and messages of all rows
against the model, and a traced tile also every export beat. The engine tests are listed below.

=============================  ==================================================  ==============================
test                           configuration                                       checks
=============================  ==================================================  ==============================
engine_costbound_l128_t4_r21   T = 4, L = 128, 24 columns by 21 rows, edge tiles   cost words of a zigzag that
                               at levels 2 and 1, one cost beat in four cycles     waits on its column pair
engine_heights_ns              tile-based, 256x141, TW = 32, OV = 4, K = 3,        north and south exports of
                               T = 4, L = 32, tiles of 64 and 21 rows, each        tiles of different heights,
                               command taken while the tile before drains          tile switch without a gap
engine_tile_levels_ov0         256x200, OV = 0, K = 3, T = 8, L = 32, second       south edge row of a tile with
                               iteration of a tile with a south neighbour at       a south neighbour
                               levels 0, 2, 3 and 4 (level 4 at half resolution)
engine_tile_levels_ov10        the same with OV = 10 at levels 0 and 2, 6 at       the same with the sender
                               level 3 and 2 at level 4                            inside the tile
engine_max_cost_l2             level 2, 40 columns by 32 rows, noise at full       costs of 1024 or more in
                               weights and a scene at raised weights               every lane
engine_max_cost_l3             level 3, 32 columns by 16 rows, the same            the same
engine_max_cost_l4_half        level 4 at half resolution, 16 columns by 8 rows,   the same, costs saturated at
                               the same                                            32767, saturated messages
engine_seeded_hier             256x170, K = 3, level 1 of a half-resolution job    seeded interior and sides,
                               of three levels (one tile of 25 rows), level 2 of   seeded imports
                               a four-level job, first and second iterations
=============================  ==================================================  ==============================

The specification's overlap limit (OV below half of H(l) at every level of a job) allows at most OV = 6 in a
job that runs level 3 and OV = 2 in one that runs level 4, so engine_tile_levels_ov10 runs those levels at 6
and 2. Each max_cost test fails when fewer than a quarter of a tile's costs are 1024 or more, and
engine_costbound_l128_t4_r21 fails when fewer zigzags than one in every two column pairs waited on costs.
In engine_heights_ns the testbench issues the next tile's command once the last cost beat of the current tile
is taken, so the store and selection hold it while the current tile drains.

The testbench takes the hop count from the define DGV_TB_CHAIN_HOPS into the localparam ChainHops, which is 2
when the define is absent, passes it to dgv_engine and prints it at the start. dv/unit/engine/engine_hops1.f
is tb_engine.f with the define set to 1. The eight tests above and engine_t4_l128, engine_tile_seeded and
engine_export_flush also run from that list, each under its own name with _hops1 added, so the store is
checked bit-exact at one hop and at the layout's two hops between its core and its lane groups.
dv/unit/engine/engine_hops16.f sets the define to 16, the specification's limit, and engine_t32_l16_hops16
runs engine_t32_l16 from it. There the round trip of 34 cycles is longer than a zigzag's first pass at
L = 16 plus the five-cycle gap, so the beliefs of a zigzag are still returning when the sequencer has
taken the zigzag fields of the next one. Its build took 822 s of CPU time and the test 11 s, with the test
run alone on two job slots (make test SUITE=engine TEST=engine_t32_l16_hops16 JOBS=2).

The top-level tests are listed below.

============================  ==================================================  ===========================
test                          configuration                                       checks
============================  ==================================================  ===========================
top_last_zigzag_abort         tile-based, 64x96, TW = 64, OV = 0, K = 2, L = 16,  the queued job after an
                              T = 4, 16 rounds, each with a job of the same kind  abort in a tile's last
                              queued                                              zigzags, bit-exact with its
                                                                                  boundary records
top_tile_edge_groups          eight tile-based jobs, 100 columns, TW = 48,        maps and boundary records
                              OV = 4, K = 2, L = 16, T = 4, three tile rows, the  of every job bit-exact
                              last 5, 11, 19, 30, 34, 45, 52 and 63 rows high
top_random_edge_groups        eight random tile-based jobs, 100 to 200 columns,   maps and boundary records
                              three tile rows, job g with edge tiles ending in    of every job bit-exact, the
                              lane group g at a row drawn by a permutation,       drawn geometry
                              random memory latency and ready and valid rates,
                              seed 87
top_random_edge_groups_2      the same, seed 88                                   the same
top_random_edge_groups_hops1  the same with ChainHops = 1 (dv/tb/top_hops1.f),    the same
                              seed 89
============================  ==================================================  ===========================

The job has two tile rows of 64 and 32 rows, one on each engine in the first outer iteration. The upper
tile's south export is the first 64 records of the parity-1 horizontal region (interface, section 6.3), and
its bursts are written as the sweep passes their columns, the last once the tile's last columns are done. A
first run of the job, checked bit-exact, counts these bursts and measures the cycles from the second to last
to the last. Each round then submits a copy with a second job queued on the same scratch area and aborts the
copy that many cycles after its own second to last burst, plus two steps less one step per round, where a
step is a quarter of the zigzag period 2L + 5. The rounds therefore walk back from just after the last burst
across the tile's last zigzags. After each abort the aborted job must have its record and no burst may be
outstanding at ABORT_DONE. The queued job, which the abort discards, then runs as a new job and must match the
model, boundary records included. The test reads only the bus, so the zigzags that the aborts meet are
inferred from the export bursts and not observed.

Each job of top_tile_edge_groups is 2 · (64 − OV) + h rows high, so its middle tile row has north and south
neighbours and the edge tiles of its last row are h rows high with a north neighbour. Their last row, h − 1,
lies in lane groups 0 to 7 in turn, and no h is a multiple of 8. The tiles of the right column are 12
columns wide.

Each run of top_random_edge_groups draws a permutation p of the rows 0 to 7 of a lane group, from the test's
seed. Job g, for g from 0 to 7 in that order, has edge tiles of h = 8g + p(g) + 1 rows, so the last row of
its edge tiles, h − 1, lies in lane group g at row p(g) of the group. The eight jobs of one run therefore end
an edge tile in every lane group and at every row of a group, and each seed gives another permutation. Row 7
of group 7 would give a last tile row of the full 64 rows, which is no edge tile, so a permutation that puts
row 7 in group 7 is drawn again. Row 0 of group 0 gives edge tiles of a single row. The geometry of each job
is drawn as follows.

==============  ==========================================================================================
field           draw
==============  ==========================================================================================
OV              even, 0 to the smaller of 30 and h − 1, because the last tile must be larger than OV
height          2 · (64 − OV) + h, which gives three tile rows with the last h rows high
TW(0)           even, from 16 or 2 · OV + 2, whichever is larger, to 96
width           100 to 140, drawn again while (width − OV) is a multiple of (TW − OV), so there are 2 to 9
                tile columns and the last is narrower than TW
K(0)            2
L, T            L from 16 to 32, T 4 or 6
other fields    census window, weights, thresholds, median and uniqueness post-pass and scene as in the
                random tests, at full resolution
==============  ==========================================================================================

Every tile of the middle row thus imports on all four sides from the second outer iteration on, and the
edge tiles import from the west, east and north. The testbench recomputes the tile rows and columns of each
drawn job with the tile rule of the design specification (section 2.5) and fails the test when they are not
as stated above. The jobs are submitted in queued batches of one to four, as in the random tests, and each
batch is collected before the next. Before each batch the memory's mean read latency (4 to 80 cycles), mean
write latency (2 to 40 cycles), ready rate of AR (30 to 100 %), ready rate of AW and W (30 to 100 %), valid
rate of R (50 to 100 %) and read interleaving are drawn again.

The frames of the random edge-group tests were 100 to 200 columns wide at K of 2 or 3 before, and the
edge-group tests took 412 to 542 s of wall-clock time each, above the runner's default limit of 300 s. They
now draw 100 to 140 columns at K = 2, which keeps two tile columns or more, the last narrower than TW, and so
imports on all four sides. top_random_edge_groups took 197.7 s of processor time (215.9 s of wall-clock
time) with coverage counters in the test step of section 8.2.6, and top_tile_edge_groups, whose jobs are
unchanged, 102.5 s (107.5 s). top_random_edge_groups_2 and top_random_edge_groups_hops1 passed on
2026-12-22 in 142.6 s and 130.2 s of wall-clock time (142.3 s and 130.0 s of processor time), after builds of
424.6 s and 403.1 s, with make test SELECT=<both tests> JOBS=2 under taskset -c 0,1 at the default
TEST_TIMEOUT of 300 s. Each of the four edge-group tests carries a limit of 900 s in
dv/tests/top.list, with the reason beside it, and the runner applies the larger of that and TEST_TIMEOUT. The
four run in make regress, and CI keeps no test that ends an edge tile in each lane group (section 8.2.6).

dv/tb/top_hops1.f is dv/tb/tb_top.f with the define DGV_TB_CHAIN_HOPS set to 1. With the define,
dgv_tb_top_wrap sets the parameter ChainHops of dgv_top to its value and prints it, and without it dgv_top
keeps its default of 2, which the gate-level runs also need. The list is not named tb_*.f, because make lint
elaborates every such list with a top of the same name.

top_tile_edge_groups passed on 2026-12-21 on the store built of lane groups (design specification, section
4.8) with make test SUITE=top (seed 86) in 120.8 s of processor time.
Each of its eight jobs matched the model in every pixel and in every boundary record (964 to 1,196 records).
On the RTL with the lane group's index port and shared exit bus it failed in its eighth job (100x183, edge
tiles of 63 rows), where the store lost the west records of the next tile whose last beat it took in the
cycle of that tile's promotion (design review, case T1). With the fix all eight jobs match the model again,
boundary records included (make test SUITE=top TEST=top_tile_edge_groups, 2026-12-22).
top_last_zigzag_abort passed with make test SUITE=top on the same day in 141.5 s.

The new tests were run on 2026-12-21 on the store without lane groups, on the shared eight-core machine
under load, with make test SUITE=engine JOBS=1 (all 25 engine tests passed) and make test SUITE=top
TEST=top_last_zigzag_abort JOBS=1. The results are listed below.

=============================  ======  =========  ==========================================================
test                           result  wall, s    notes
=============================  ======  =========  ==========================================================
engine_costbound_l128_t4_r21   pass    10.6       11 zigzags of each tile waited on costs (12 column pairs)
engine_heights_ns              pass    24.5       five tiles, the last four taken while the tile before drained
engine_tile_levels_ov0         pass    19.7
engine_tile_levels_ov10        pass    20.5
engine_max_cost_l2             pass    5.6        every cost of the noise tile and 96 % of the scene tile's
                                                  at 1024 or more
engine_max_cost_l3             pass    4.0        every cost of the noise tile and 99 % of the scene tile's
                                                  at 1024 or more
engine_max_cost_l4_half        pass    2.4        30,464 saturated message values in the noise tile
engine_seeded_hier             pass    19.0
top_last_zigzag_abort          pass    242.2      12 bursts, the last 267 cycles after the one before, and
                                                  13 rounds aborted 9 to 117 cycles before that time, with
                                                  the last burst not yet written
=============================  ======  =========  ==========================================================

The random edge-group tests were run on 2026-12-22 on the RTL before the fix of design review case T1, on
which top_tile_edge_groups failed, on the shared eight-core machine under load. The Verilator runs used make test
SUITE=top with JOBS=3 (ChainHops = 2) and JOBS=2 (ChainHops = 1). The team simulator ran
top_random_edge_groups and top_random_edge_groups_hops1 through make test SUITE=top JOBS=2 with SIM set to
the TEAM_SIM of the Makefile. It draws other random numbers from the same seed, so its runs had their own
permutations. The results are listed
below, with the processor time of the test alone.

============================  =========  ====  ======  ========  ========================  ==========
test                          simulator  seed  result  cycles    group 7 edge tiles        CPU, s
============================  =========  ====  ======  ========  ========================  ==========
top_random_edge_groups        Verilator  87    pass    779,831   row 3, 60 rows            220.0
top_random_edge_groups_2      Verilator  88    pass    829,754   row 4, 61 rows            244.0
top_random_edge_groups_hops1  Verilator  91    pass    699,522   row 6, 63 rows            190.1
top_random_edge_groups        team       87    pass    666,188   row 0, 57 rows            204.9
top_random_edge_groups_hops1  team       91    pass    809,286   row 1, 58 rows            337.1
============================  =========  ====  ======  ========  ========================  ==========

Every job of these runs matched the model in every pixel and in every boundary record (770 to 8,036 records
a job). The seed of top_random_edge_groups_hops1 was chosen because its permutation puts row 6 in group 7,
which gives edge tiles of 63 rows, the height of the failing job of top_tile_edge_groups. The build of
ChainHops = 2 also ran seed 96 outside the lists, with the plusargs of the list line, and its permutation
also ends in row 6 of group 7 (a frame of 145x187 at OV = 2, TW = 78, K = 3, L = 19, T = 6). It passed in
248.0 s. The random draw has thus not reproduced the failure of top_tile_edge_groups, which needs more than
an edge tile ending in lane group 7.

Both builds also ran top_tile_edge_groups directly with its list's seed and plusargs. At ChainHops = 2 it
failed as it did before the fix, with the same assertion at the same time (600,381,250 ps). At
ChainHops = 1 it passed, with every job matching the model in every pixel and boundary record, in 74.2 s.
An earlier draw of the random test, which could put row 7 in group 7, passed with seeds 87, 88 and 89 in
201.2 s, 277.5 s and 244.5 s, the first two with a last tile row of 64 rows.

5 Targets and measurements
==========================

The measurements of the stated targets and the targets that they are compared with are listed below. Each
figure in the README names the make target that measured it.

=====================================  =========================  ==========================================
target                                 limit                      measured by
=====================================  =========================  ==========================================
PE utilization, hierarchical job,      at least 85 %              top_util_hier on the completion record,
256x128, L = 64, 200 cycles latency                               with the loss account and its residue
1280x800 at L = 64                     at least 30 frames/s at    make framerate (framerate_1280x800),
                                       400 MHz                    checked against the model, outside CI
accuracy on synthetic scenes           at least 95 % of           model accuracy program, top_accuracy_block,
                                       non-occluded valid pixels  top_accuracy_hier and
                                       within one disparity       top_accuracy_hier_textured
fixed point against double precision   at most 1 % of pixels      model accuracy program
                                       more than one disparity
                                       apart
zigzag period                          2L + 6 cycles or less      PE and engine tests
=====================================  =========================  ==========================================

A missed accuracy target fails its check. The model's accuracy program (dv/model/tests/accuracy.c) runs
block-based, tile-based and hierarchical jobs of 256x128 at L = 64 on random-dot and textured scenes, each in
fixed point and in double precision. It exits with an error when a fixed-point job has fewer than 95 % of its
non-occluded valid pixels within one disparity of the ground truth, or when more than 1 % of its pixels lie
more than one disparity from the double-precision run. For each job it prints the number of misses and the
first ten, with their position, truth and result, and the first ten pixels that lie apart. make -C dv/model
check, which make test and make regress run first unless SUITE is given, runs it on one seed of each scene
kind (12 jobs), and make -C dv/model accuracy on two (24 jobs).

At the top level, a test with +ACCURACY=16 hands the maps that the RTL wrote to the model's accuracy check
after comparing them with the model. The testbench prints the figure, the number of misses and the first ten
misses, and raises an error when the figure is below AccuracyTargetPerMille (950, dv/tb/dgv_tb_env.svh) or
when no pixel could be counted. top_accuracy_block (random-dot, block-based, 256x128) and
top_accuracy_hier_textured (textured, three levels, 128x64) run in CI, and top_accuracy_hier (random-dot,
three levels, 256x128) in make regress.

The cost channel sends a column pair row by row, and level 1 of a step reads the new pair, so a zigzag can
wait for costs in a narrow tile. The engine test measures such a period from the cycle in which the store
took the last cost beat of the zigzag's own columns, when that beat came after the previous zigzag
started. A store that refused one of those beats during the wait gets no such allowance.

6 Sign-off checks
=================

make lint runs Verilator with -Wall and slang on the shipped build and on the unit builds listed in
rtl/lint_builds.txt, with every waiver and its reason in rtl/lint_waivers.vlt. It also elaborates every
testbench of dv/unit and dv/tb with slang, where a warning fails as an error. make elab runs the synthesis
tool's design checks, which refuse latches, combinational loops and undriven or multiply driven nets. These
three run in CI through .ci/run.

6.1 Coverage
------------

make test builds the unit and top-level testbenches with Verilator line, branch and user coverage, at the
optimization of each testbench's test build, and runs the tests of dv/tests/ci.select, dv/coverage/units.select
and dv/coverage/top.select on them. make coverage merges the data of every test of that run and reports it
with dv/coverage/report.py. Lines and branches are counted in every file of rtl/dgv_top.f. The lines of
the bound checkers and cover modules are not counted, but their cover properties are reported. The memory
models behind the RAM wrappers are not counted, because they are not shipped. A branch is an if, else, case item or ?:
arm, and a line is hit when any point on it is hit.

Each unit is covered from its own testbench where it has one. The top-level selection adds a tile-based job,
because the engine's arbitration of the cost channel, the boundary unit and selection on the shared read and
write ports is reached only at the top level, and top_held_command_abort and top_held_command_error, which
end a job while the scheduler holds a tile for two full engines (section 4.3). The top-level tests of
dv/tests/ci.select add more tile-based and hierarchical jobs, errors, aborts and resets. top_request_mux, in
which both clients of each request mux ask at once, and top_flush_points, which flushes the cost channel,
the pyramid unit and the boundary unit while they are busy, ran in the coverage step before and now run in
make regress, because the other CI tests reach every point that they reach (section 8.2.6). The unit
selection was chosen from the whole unit lists so that it reaches every point that they reach, in about a
tenth of their run time.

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
np_group    dgv_np_group, dgv_np_lanes, dgv_np_msgmem, dgv_np_norm, dgv_pe
np_core     dgv_np_core, dgv_np_array, dgv_np_chain, dgv_np_prefetch, dgv_recip_rom
store       dgv_np_*
select      dgv_select, dgv_select_*
boundary    dgv_boundary, dgv_boundary_*
postfilter  dgv_postfilter, dgv_postfilter_read, dgv_median9, dgv_post_fifo, dgv_post_rob,
            dgv_post_writer
upsample    dgv_upsample, dgv_upsample_*, dgv_div_pipe
top         dgv_top, dgv_engine, dgv_engine_ctrl, dgv_request_mux
==========  ===================================================================================

make coverage fails in any of these cases:

- a unit, or the design as a whole, is below 90 % of its lines or of its branches after exclusions
- a cover property is never hit and has no exclusion
- a test of the make test run fails, or a test that passed leaves no coverage data
- there is no make test run to report on and make test cannot make one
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
property that cannot be hit in simulation is waived the same way, and the report shows it as waived. Only
c_job_ok of dgv_sched_props, a cover of the prover's own tracked tile, is waived.

6.1.2 Cover points
..................

Cover properties are placed in bound cover modules (rtl/dgv_*_cover.sv) and in a few checkers, and each of
these files is listed in rtl/dgv_checkers.f. A property is disabled in reset and in the first cycle after it.
The points of the DMAs, the scheduler, selection and the post-pass units are named in the results of
section 6.1.3. Those of the cost channel, pyramid unit, store, boundary unit and PEs are described below.
They are bound to the ports of each unit and to the internal signals in the following table, so a change to
one of these units must keep those names or change the bind with them.

=============  ===================================================================
module         internal signals of the bind
=============  ===================================================================
dgv_cost       advance, right_ready, left_ready, walk_active
dgv_pyramid    ctx_count, ctx.level, in_next.row_shift
dgv_np_core    plan_valid, launch, u_seq.credits, u_seq.credit_take
dgv_np_lanes   port_beat.bypass
=============  ===================================================================

The cover points of the cost channel (dgv_cost_cover) are listed below.

==========================  ==========================================================================
cover point                 event
==========================  ==========================================================================
c_census_5x5                a tile command taken in a job with the 5x5 census window
c_census_7x7                the same with the 7x7 window
c_census_9x7                the same with the 9x7 window
c_left_image_edge           a cost beat of column 0 taken
c_right_image_edge          a cost beat that ends at the last column of the frame taken
c_match_left_of_image       a cost beat taken whose last column is below d_base, so that every lane
                            matches a pixel left of the right image
c_walk_waits_for_fill       the walk may advance, but a buffer row that its next item reads has not
                            arrived
c_read_request_stalled      an image read request held by the read DMA
c_output_stalled            a cost beat held by the consumer
c_command_while_busy        a tile command taken before the tile ahead of it has finished
c_flush_busy                a flush while the channel is busy
==========================  ==========================================================================

The cover points of the pyramid unit (dgv_pyramid_cover) are listed below.

==========================  ==========================================================================
cover point                 event
==========================  ==========================================================================
c_level_0 to c_level_4      an output beat of that level taken, one point for each level
c_level_change_queued       a tile command of another level taken while a tile is being summed
c_odd_level_width           a coarse beat of one column, the last column of an odd level width
c_copied_row                an input row taken whose weight is doubled for the copied last row of an odd
                            finer level height
c_level_4_saturated         a level-4 cost at 32767 taken in a column and lane that hold a cost (design
                            specification, section 2.2)
c_pass_beyond_frame         an input beat of no columns taken, a level-3 or level-4 pass beyond the frame
c_output_stalled            an output beat held by the store
c_flush_busy                a flush while the unit is busy
==========================  ==========================================================================

The four record sides of the port between the store and the boundary unit are covered once, by the store's
cover module at its own end of the port, in both directions (c_import_* and c_export_*). In an engine these
are the same handshakes that the boundary unit sees, so its cover module does not repeat them. The cover
points of the store (dgv_nodeplane_cover) are listed below.

==========================  ==========================================================================
cover point                 event
==========================  ==========================================================================
c_import_west               a west record beat taken from the boundary unit
c_import_east               the same on the east side
c_import_north              the same on the north side
c_import_south              the same on the south side
c_seed_taken                a seed beat taken
c_export_north              the last beat of the north records taken by the boundary unit
c_export_east               the same on the east side
c_export_south              the same on the south side
c_export_west               the same on the west side
c_export_held               an export beat held by the boundary unit
c_zigzag_waits_for_credit   a zigzag with final nodes launched in the cycle after it waited with every
                            selection credit lent
c_flush_busy                a flush while the store is busy
==========================  ==========================================================================

The cover points of the boundary unit (dgv_boundary_cover) are listed below.

==========================  ==========================================================================
cover point                 event
==========================  ==========================================================================
c_fetch_seed                a seed beat taken by the store
c_read_held                 a scratch read request held by the read DMA
c_write_held                a write request or write data beat held by the write DMA
c_store_holds_import        a record beat held by the store
c_flush_busy                a flush while the unit is busy
==========================  ==========================================================================

The cover points of the PEs (dgv_pe_cover) are bound to the message array and are hit when any valid lane
reaches them. They are listed below.

==========================  ==========================================================================
cover point                 event
==========================  ==========================================================================
c_incoming_clamped_high     a first-pass beat whose M − n on an edge not marked zero is above 32767
c_incoming_clamped_low      the same below −32768
c_belief_at_limit           a belief of 32767
c_message_at_upper_limit    an output message of 32767
c_message_at_lower_limit    an output message of −32768
c_norm_negative             a new norm below zero
c_norm_clamped              a new norm clamped by sat16, which the rounding of RECIP(L) allows for many
                            L (design specification, section 2.3)
c_shortest_range            a zigzag at L = 16, the least range (interface, section 4.2) and the first
                            entry of the RECIP table
c_longest_range             a zigzag at L = 128, the last entry
c_all_edges_zero            a zigzag with a lane whose four edges are all marked zero
c_bypass_at_once            a second pass that starts in the cycle after the first pass ends, so that
                            the bypass beats carry it
c_bypass_after_gap          a bypass beat after a cycle without a beat
c_zigzag_at_full_rate       a zigzag that starts 2L + 5 cycles or less after the one before (design
                            specification, section 4.3)
==========================  ==========================================================================

6.1.3 Results
.............

The figures below were measured by make coverage in the two-core CI run on commit f59e68d (section 8.2.10).
Excluded lines and branches are not part of the totals.

==========  ======  =======  ========  ==========  ========  ==========
unit        lines   lines    branches  branches    excluded  excluded
                    hit                hit         lines     branches
==========  ======  =======  ========  ==========  ========  ==========
shared      72      100 %    37        100 %       3         1
regs        413     99.8 %   171       99.4 %      3         4
sched       341     100 %    105       99.0 %      2         2
rdma        82      100 %    36        100 %       0         0
wdma        124     100 %    42        100 %       0         0
cost        796     99.6 %   262       99.6 %      0         0
pyramid     203     100 %    55        100 %       0         0
np_group    588     100 %    177       100 %       0         0
np_core     281     100 %    146       100 %       0         0
store       836     99.8 %   298       100 %       0         0
select      629     100 %    199       100 %       6         3
boundary    647     99.4 %   264       98.5 %      2         1
postfilter  390     100 %    183       100 %       3         3
upsample    396     100 %    170       100 %       1         2
top         55      100 %    24        100 %       0         0
all units   5853    99.8 %   2169      99.7 %      20        16
==========  ======  =======  ========  ==========  ========  ==========

The report counts 131 of 132 cover points hit and c_job_ok waived. The flush cover points c_flush_busy of
the cost channel and the pyramid were hit 27 times each in the run, and that of the boundary unit 12 times.

The points still missed are listed below (build/coverage/missed.txt).

==============================  ======================================================================
file and lines                  missed
==============================  ======================================================================
dgv_cost_walk 315 to 318        the clamps of a function that returns from its branches
dgv_boundary_layout 116 to 119  tile_height_shift, a function that returns from its case items
dgv_regs_check 390 to 391       a multiply operand with bits above the product width
dgv_np_seq 286 to 287           flush_q in StateWait
dgv_sched 698                   the last outer iteration above the finest level, which level_turn takes first
==============================  ======================================================================

Verilator 5.052 may leave the points of a function that returns from its branches at 0 although they run, so
the first two rows may be a limit of the counting rather than of the tests. They are not excluded,
because no run shows that they are taken. The clamps of sat16 in dgv_pkg are excluded on that ground, because the PE
cover points c_incoming_clamped_high and c_incoming_clamped_low show them taken.

Of the 139 cover properties, 138 are hit and c_job_ok of dgv_sched_props is waived in simulation. The
counts below come from the same run (build/coverage/report.txt), summed over every test and instance.

=========================  =======================  =======
cover point                file                        hits
=========================  =======================  =======
c_longest_wait             dgv_arb_rr_checker.sv       7947
c_fetch_west               dgv_boundary_cover.sv      44424
c_fetch_east               dgv_boundary_cover.sv      44424
c_fetch_north              dgv_boundary_cover.sv      42774
c_fetch_south              dgv_boundary_cover.sv      42774
c_fetch_seed               dgv_boundary_cover.sv       4912
c_write_north              dgv_boundary_cover.sv        138
c_write_east               dgv_boundary_cover.sv        164
c_write_south              dgv_boundary_cover.sv        140
c_write_west               dgv_boundary_cover.sv        164
c_read_held                dgv_boundary_cover.sv      78335
c_write_held               dgv_boundary_cover.sv      78072
c_store_holds_import       dgv_boundary_cover.sv     103505
c_flush_busy               dgv_boundary_cover.sv          1
c_census_5x5               dgv_cost_cover.sv             17
c_census_7x7               dgv_cost_cover.sv             11
c_census_9x7               dgv_cost_cover.sv             19
c_left_image_edge          dgv_cost_cover.sv           5306
c_right_image_edge         dgv_cost_cover.sv           5207
c_match_left_of_image      dgv_cost_cover.sv          61645
c_walk_waits_for_fill      dgv_cost_cover.sv           9295
c_read_request_stalled     dgv_cost_cover.sv          11838
c_output_stalled           dgv_cost_cover.sv          30207
c_command_while_busy       dgv_cost_cover.sv             39
c_flush_busy               dgv_cost_cover.sv              1
c_read_after_response      dgv_dma_props.sv              44
c_token_behind_full        dgv_fifo_checker.sv       301351
c_import_west              dgv_nodeplane_cover.sv      1400
c_import_east              dgv_nodeplane_cover.sv      1400
c_import_north             dgv_nodeplane_cover.sv       231
c_import_south             dgv_nodeplane_cover.sv       672
c_seed_taken               dgv_nodeplane_cover.sv        61
c_export_north             dgv_nodeplane_cover.sv        12
c_export_east              dgv_nodeplane_cover.sv         8
c_export_south             dgv_nodeplane_cover.sv        11
c_export_west              dgv_nodeplane_cover.sv        12
c_export_held              dgv_nodeplane_cover.sv     25781
c_zigzag_waits_for_credit  dgv_nodeplane_cover.sv        19
c_flush_busy               dgv_nodeplane_cover.sv       148
c_incoming_clamped_high    dgv_pe_cover.sv             5127
c_incoming_clamped_low     dgv_pe_cover.sv             5476
c_belief_at_limit          dgv_pe_cover.sv             7001
c_message_at_upper_limit   dgv_pe_cover.sv            11289
c_message_at_lower_limit   dgv_pe_cover.sv            10612
c_norm_negative            dgv_pe_cover.sv             1151
c_norm_clamped             dgv_pe_cover.sv              127
c_shortest_range           dgv_pe_cover.sv             1090
c_longest_range            dgv_pe_cover.sv               14
c_all_edges_zero           dgv_pe_cover.sv               67
c_bypass_at_once           dgv_pe_cover.sv             1591
c_bypass_after_gap         dgv_pe_cover.sv               39
c_zigzag_at_full_rate      dgv_pe_cover.sv             1559
c_start_full_res           dgv_postfilter_cover.sv        3
c_start_half_res           dgv_postfilter_cover.sv        6
c_threshold_invalid        dgv_postfilter_cover.sv     2907
c_threshold_mixed          dgv_postfilter_cover.sv     2800
c_median_invalid_centre    dgv_postfilter_cover.sv     2377
c_median_invalid_result    dgv_postfilter_cover.sv      475
c_median_off               dgv_postfilter_cover.sv      674
c_output_credits_used      dgv_postfilter_cover.sv    34513
c_upsampler_stalled        dgv_postfilter_cover.sv    35005
c_request_stalled          dgv_postfilter_cover.sv       81
c_flush_busy               dgv_postfilter_cover.sv       18
c_flush_waits_for_writer   dgv_postfilter_cover.sv       16
c_level_0                  dgv_pyramid_cover.sv       80074
c_level_1                  dgv_pyramid_cover.sv       20196
c_level_2                  dgv_pyramid_cover.sv        4822
c_level_3                  dgv_pyramid_cover.sv        1153
c_level_4                  dgv_pyramid_cover.sv         256
c_level_change_queued      dgv_pyramid_cover.sv          10
c_odd_level_width          dgv_pyramid_cover.sv         734
c_copied_row               dgv_pyramid_cover.sv        1856
c_level_4_saturated        dgv_pyramid_cover.sv         160
c_pass_beyond_frame        dgv_pyramid_cover.sv         185
c_output_stalled           dgv_pyramid_cover.sv       37948
c_flush_busy               dgv_pyramid_cover.sv           1
c_hold_then_load           dgv_rdma_checker.sv           10
c_ar_backpressure          dgv_rdma_checker.sv          897
c_all_clients_request      dgv_rdma_cover.sv          24459
c_every_slot_busy          dgv_rdma_cover.sv          30439
c_ar_stalled               dgv_rdma_cover.sv           1373
c_hazard_hold              dgv_rdma_cover.sv          15638
c_issue_beside_hold        dgv_rdma_cover.sv            528
c_slave_error              dgv_rdma_cover.sv            440
c_decode_error             dgv_rdma_cover.sv            595
c_flush_pending            dgv_rdma_cover.sv              6
c_idle_after_stop          dgv_rdma_cover.sv             14
c_reset_in_traffic         dgv_rdma_cover.sv              4
c_token_started            dgv_regs_checker.sv        18029
c_records_full             dgv_regs_checker.sv          281
c_record_read              dgv_regs_props.sv             23
c_both_engines_busy        dgv_sched_cover.sv         18812
c_issue_next_iteration     dgv_sched_cover.sv            42
c_next_level               dgv_sched_cover.sv            10
c_post_pass                dgv_sched_cover.sv          2363
c_read_error               dgv_sched_cover.sv             3
c_write_error              dgv_sched_cover.sv             3
c_abort                    dgv_sched_cover.sv             5
c_errors_together          dgv_sched_cover.sv             2
c_fault_in_post            dgv_sched_cover.sv             4
c_start_after_failure      dgv_sched_cover.sv             8
c_job_ok                   dgv_sched_props.sv             0
c_best_first               dgv_select_cover.sv       158471
c_best_last                dgv_select_cover.sv         2913
c_offset_negative          dgv_select_cover.sv        68110
c_offset_positive          dgv_select_cover.sv        93517
c_offset_whole             dgv_select_cover.sv        25737
c_invalid_node             dgv_select_cover.sv         9685
c_zero_margin              dgv_select_cover.sv       229804
c_confidence_saturated     dgv_select_cover.sv        98468
c_tile_maps                dgv_select_cover.sv           59
c_tile_raw                 dgv_select_cover.sv           60
c_tile_seed                dgv_select_cover.sv           10
c_tile_no_output           dgv_select_cover.sv           24
c_node_waits_for_buffer    dgv_select_cover.sv          159
c_request_stalled          dgv_select_cover.sv       147446
c_data_stalled             dgv_select_cover.sv       146770
c_flush_busy               dgv_select_cover.sv            3
c_start_half_res           dgv_upsample_cover.sv          6
c_start_bypass             dgv_upsample_cover.sv          3
c_zero_weight_sum          dgv_upsample_cover.sv        429
c_output_credits_used      dgv_upsample_cover.sv       6303
c_request_stalled          dgv_upsample_cover.sv        736
c_flush_busy               dgv_upsample_cover.sv        398
c_flush_waits_for_writer   dgv_upsample_cover.sv        397
c_token_done               dgv_wdma_checker.sv          718
c_write_waits              dgv_wdma_checker.sv           12
c_w_token_last             dgv_wdma_checker.sv          730
c_all_clients_eligible     dgv_wdma_cover.sv           8164
c_table_full               dgv_wdma_cover.sv           6201
c_aw_stalled               dgv_wdma_cover.sv           1577
c_w_stalled                dgv_wdma_cover.sv           7967
c_read_interlock           dgv_wdma_cover.sv            119
c_slave_error              dgv_wdma_cover.sv             23
c_decode_error             dgv_wdma_cover.sv             20
c_flush_with_table         dgv_wdma_cover.sv           1117
c_idle_after_stop          dgv_wdma_cover.sv             12
c_reset_in_traffic         dgv_wdma_cover.sv              9
c_response_owner           dgv_wdma_props.sv            408
=========================  =======================  =======

6.1.4 Run time
..............

make coverage JOBS=1 took 25 min 5 s of wall-clock time and 17 min 12 s of CPU time (990 s user, 42 s
system) on the shared eight-core machine at a load of about 28. The thirteen builds took 944 s, of which the
top level took 335 s and the engine 149 s, and the 31 tests took 559 s. With JOBS=2 or more, the top-level
and engine builds run at the same time, and the top-level build sets the shortest possible run time. The
whole unit lists would add about 5,000 s of tests, measured with the same builds.

These figures predate the five unit tests that the cover points of section 6.1.2 added to the selection
(cost_census7_odd, cost_level4, nodeplane_export_done_t4_l16, engine_slow_writes and boundary_flush). In the
make coverage JOBS=2 run of section 6.1.3 they took 108 s of the 452 s of all 37 tests.

6.2 Mutation testing
--------------------

One-line faults are drawn from the RTL by dv/mutants/draw.sh with a fixed seed, kept in dv/mutants/mutants.tsv
and applied to copies of the RTL, each run against the test named in its row. The script classes every drawn
line as control (conditions, case labels, single-bit decisions, counters, and state, handshake, address and
enable names) or datapath (other arithmetic and data muxing) and records the class. With -s it draws a share
per unit, half from each class, and with -c from one class only. Later draws add rows and skip lines already
in the table. A row whose fault fails the Verilator width check stays in the table as no build and is left
out of CI. A PREFIX that ends in .sv names one file, so that dgv_select.sv can be drawn without the other
selection files. The constant operator passes over constants inside brackets and in a cast width, because a
changed part-select bound or cast width fails the width check.

make mutants [MUTANT=id] runs rows and records their results, and make prove MUTANT=id (dv/mutants/prove.sh,
an equivalence proof by eqy with one setup per module or parameter set in dv/mutants/eqy) marks a survivor
equivalent. A row that is equivalent only at the values that are read has SymbiYosys setups of its own
(rowID.sby and rowID.NAME.sby), which replace the module's, and its test column names them. PROVE_JOBS=N lets the proof run N partitions at once. Where a later test of the unit kills a
survivor of its drawn test, a comment line of the table names that test, and the row runs it. A build error
or a wall-clock time-out is never a kill, but the testbench's cycle watchdog is. A unit's rows join CI
(dv/mutants/ci_units.list) once every one of them that builds is killed or proved equivalent, and make
mutants-ci then runs the killed rows of those units and fails unless each is killed again.

A mutant's copy is built with the coverage counters and optimization of the test step's builds, so that it
takes their objects from the object cache, and its test runs with +STOP_AT_ERROR. The top-level, engine and
node-plane testbenches then end at their first mismatch with $fatal instead of at the end of the frame. The
other testbenches report a mismatch with $error, which ends a Verilator run at the first error in any case,
and a failed assertion ends every run at once.

The table below gives the state of each unit after make mutants and make prove. Rows 15 and 33 are waived as
equivalent without a proof. In row 15, update_count is cleared in the idle state before any job can start.
Row 33 is described below.

=========  ==========================================  ====  ======  ======  ======  ========  =====  =====
unit       RTL files                                   rows  killed  proved  waived  survived  no     in CI
                                                                                               build
=========  ==========================================  ====  ======  ======  ======  ========  =====  =====
sched      dgv_sched                                   7     6       0       1       0         0      yes
regs       dgv_regs                                    4     2       2       0       0         0      yes
dma        dgv_wdma, dgv_rdma                          12    12      0       0       0         0      yes
cost       dgv_pyramid, dgv_cost_slots, dgv_cost_tile  10    9       1       0       0         0      yes
post       dgv_postfilter*, dgv_median9,               9     7       1       0       0         1      yes
           dgv_upsample*
nodeplane  dgv_np_*                                    7     6       0       1       0         0      yes
pe         dgv_pe                                      10    8       0       0       0         2      yes
select     dgv_select*                                 20    13      1       0       0         6      yes
boundary   dgv_boundary*                               5     4       0       0       0         1      yes
np_array   dgv_np_group, dgv_np_core                   14    12      2       0       0         0      yes
=========  ==========================================  ====  ======  ======  ======  ========  =====  =====

Rows 91 to 99 of the read DMA were drawn on rtl/dgv_rdma.sv in three draws of three rows (seeds 8908, 8909
and 8910), and rdma_random kills each of them (make mutants MUTANT=id). Rows 94, 98 and 99 lie on the head and
spare registers of the client queues and are killed by the read DMA checker's refill and spare rules. Rows 92
and 97 are killed by the testbench's drain limit, which counts cycles.

Rows 32 and 33 change the launch gate and the normalization capture of the north and south exports of the
store. Both need a tile with neighbours and a held export ready, which only the export tests of section 4.2
give. Row 32 was killed by nodeplane_export_hold_t32_l16 and nodeplane_export_hold_t16_l32, in which the store
checker flags a north or south export captured into a slot that is still to be sent, and survived the other
export tests. On the final RTL of this release, whose store opens its ports 2 · ChainHops + 1 cycles after
reset, nodeplane_export_hold_t32_l16 no longer reaches a full slot and the row survives it, so the row now
names nodeplane_export_hold_t16_l32. On that RTL the row is killed by nodeplane_export_hold_t16_l32,
nodeplane_export_t32_l16 and nodeplane_export_t10_l51 and survives nodeplane_export_t16_l32,
nodeplane_export_t30_l17 and nodeplane_export_t8_l64 (make mutants on copies of the row with each test,
2026-12-22). Row 33 survives every nodeplane test. Against the unchanged store it changed neither the checks
nor the end time of the thirteen export tests, nor of eight further runs at T = 4 to 32, L = 16 to 128, OV = 0
to 6 and holds of up to 5000 cycles.

Row 33 takes the norm slot and the sending sides on every write beat and on every cycle in which the sequencer
still holds the last flag of a finished zigzag, where the store takes them at the last beat only. The two
agree as long as the slot and sides seen at the last beat hold until the zigzag's norms arrive. The assertion
a_norm_target_held (dgv_np_hexp_checker) checks exactly that in every nodeplane, engine and top-level run, so
the row is waived as equivalent under that check, without a proof, and the store's other rows run in CI.

Most rows that do not build take the constant operator to the bound of a part-select or the width of a cast.
Four of the first five datapath rows of selection are such rows. Rows 58 to 65 test selection's datapath
further. They were drawn from dgv_select, dgv_select_div and dgv_select_pack with draw.sh -s -c datapath 8
4107 select=select.sv,select_div,select_pack:select_random_long, which leaves out the layout and slot
tracker files. Six are killed by select_random_long, row 65 through the cycle watchdog and row 62 through
a_node_in_core. Rows 61 and 63 do not build, because the add and subtract operators changed a cast width.
The argmin is in the slot tracker (dgv_select_track), so no row of this draw covers it.

Rows 66 to 70 cover the slot tracker, which holds each lane's argmin and second best and the queue of
finished zigzags. They were drawn with draw.sh -s 6 5120 select=select_track.sv:select_random_long, and the
operators applied to only two of its datapath lines. Row 70 lets a later tie win in an
ascending pass, and a map byte written under select_random_long differs from the model's. Rows 66, 68 and
69 break the snapshot gate, the single-lane test and the queue fill flags, and selection's checker flags a
node outside the tile core (a_node_in_core). Row 67 leaves the belief register's valid and snapshot flags
uncleared by a reset or a flush. A flush is held until selection is idle, by which time both have drained,
and the testbench holds its first reset for five cycles without beliefs, so row 67 survives
select_random_long. select_reset_pulse applies a one-cycle reset just after the last beat of a zigzag with
final nodes, and kills it, because that zigzag then takes a queue slot after the reset and selection does
not return to idle.

Rows 71 to 74 are chosen by hand and plant faults in the PE's norm clamp. Rows 71 and 73 take out the clamp
above the high limit and below the low limit, so the norm wraps, and rows 72 and 74 move either limit one
step inward. pe_norm_clamp_l23, pe_norm_clamp_l67 and pe_norm_clamp_l126, in which the mean of the messages
passes both limits, each kill the row that names them.

Rows 75 to 82 were drawn over the lane group (dgv_np_group, seed 7203) and rows 83 to 90 over the store's
core (dgv_np_core, seed 7305), and committed before they ran. When the group took its index as a port in
place of the parameter FirstRow, the rows were mended to their new lines. Row 77 names a line whose text
changed. The rows were mended again when the store's beat stages and
delay lines came from shared modules (dgv_np_stage_line, dgv_np_delay). Row 84 cleared the belief round-trip
line outside reset, and that reset moved into dgv_np_delay, so the row now names the core's own reset line,
that of the groups' idle register. Rows 79 and 82 left the table when the north copy moved out of the
lane groups into dgv_np_north_copy, because their lines are gone. Row 79 gave the north copy to group 7 in
place of group 0 and was killed by nodeplane_export_t8_l64. Row 82 set the north copy of every group but
group 0 to ones and was neither killed nor proved. The table below gives the result of each row with make
mutants MUTANT=id, the test that ran and the CPU time of its build and test in the runner's summary, and for
rows 75 and 81 the processor time of make prove MUTANT=id. The 13 killed rows were run again on the tree
before the north copy moved, one at a time with MUTANT_JOBS=2 make mutants MUTANT=id under taskset -c 2-7 at
a load average of about 20 to 27, and each was killed. Together they took 1,622 s of processor time (user and
system time of the 13 make runs), 1,596 s of it in builds.

===  ====================================================  ========  ================================  ======
row  fault                                                 result    test                              CPU, s
===  ====================================================  ========  ================================  ======
75   copy written in every cycle without a second-pass     proved    row75.sby and row75.pe.sby        86
     write-back beat
76   lane edges marked zero when they leave the tile or    killed    nodeplane_export_t8_l64           228
     when their side carries zero
77   lane edges decoded for row first_row − r              killed    nodeplane_export_t8_l64           70
78   zigzag start seen on every valid beat                 killed    nodeplane_export_t8_l64           89
80   copy read enable cleared outside reset                killed    nodeplane_export_t8_l64           88
81   outer values of edges marked zero set to ones         proved    row81.sby and row81.pe.sby        357
83   belief fields taken in every cycle but the one a      killed    engine_t32_l16_hops16             258
     round trip after a first beat
84   groups' idle register held set outside reset          killed    engine_edge                       292
85   export records counted on zero sides                  killed    nodeplane_export_watchdog_t4_l16  236
86   merge subtracts the current export beats              killed    nodeplane_export_watchdog_t4_l16  26
87   export counters cleared only by a reset in a flush    killed    nodeplane_export_watchdog_t4_l16  29
88   groups idle when any group is idle                    killed    nodeplane_idle_hold_t8_l32        26
89   north and south records counted by rows               killed    nodeplane_export_watchdog_t4_l16  28
90   merge only when a start and a promotion meet          killed    nodeplane_export_t8_l64           25
===  ====================================================  ========  ================================  ======

Rows 85 to 87 and 89 stall the export order, so no tile ends. With the default watchdog of 4,000,000 cycles
their runs reached the runner's 300 s limit first, at about 10,000 cycles per second on the loaded machine.
nodeplane_export_watchdog_t4_l16 stops each of them at 150,000 cycles in 4 to 7 s of CPU time. Row 88
ORs the groups' idle bits. Every group returns its bit in the same cycle in normal runs, so only the held bit
of nodeplane_idle_hold_t8_l32 shows it, where the first flush ends while group 5 still holds its bit low.
Row 83 changes belief_info in every cycle but the one at which the beliefs of a zigzag begin to return.
Selection takes the zigzag fields at the first belief beat only, so the change shows only where the next
zigzag's fields arrive while beliefs are still returning, which needs a round trip longer than L + 5 cycles.
At 16 register hops and L = 16 a_belief_info_held of dgv_np_array_checker catches it. The copy of row 85
compiles most of the testbench's generated code again, which takes 352 s of its CPU time.

Rows 75 and 81 change values that no lane reads. Row 75 also writes the group's border copy in every cycle
whose write-back beat has valid and second low, at the address that the beat holds. Such a word is rewritten
by the next first pass before any read whose value a PE uses, but the copy RAM holds other contents, so the
row is equivalent only at the values that are read.
Two SymbiYosys setups of its own (dv/mutants/eqy/row75.sby and row75.pe.sby, which make prove MUTANT=75 runs
in place of the module's setup) prove that by k-induction.

* row75.sby (dgv_np_group_copy_proof.sv) holds the original group with its PEs, message banks, norm, cost,
  record and seed parts and macros as black boxes with free outputs. For one copy address, chosen freely and
  held, it tracks whether the mutant's word differs from the original's, which holds from an extra write
  until the next write-back of a first-pass beat at that address. It asserts that a differing word is read
  only for a bypass beat, one of the first PeBypassBeats beats of a second pass as the lanes' own decode
  marks it (port_beat.bypass of dgv_np_lanes), and that every second-pass beat at stage 4 takes the word of
  its own read. The setup restates the row's write enable. Helper assertions tie the group's beat stages,
  its write-back line and the lanes' beat counters to a copy of the port stream.
* row75.pe.sby (dgv_pe_bypass_proof.sv) compares two PEs that start in the same state and take the same
  inputs, except for messages that differ on second-pass beats that reach stage 1 as bypass beats or with
  valid low. It proves that the recursion, threshold, bypass copies, sums, norm inputs and parameters stay
  equal, that the output messages of valid beats are equal, and that the belief is equal for valid
  first-pass beats. The norm products are cut, because they are loaded from the sums and the reciprocal
  alone.

Together they show that the group's messages of valid beats, its norms and its beliefs with belief_valid
high equal those of the original. Every reader of the messages in the group and the core (bank and copy
writes, the record and export captures) takes them with a valid write-back beat. Values of beats with valid
low are not compared. They can differ after a reset that stops a zigzag in its first bypass beats, until
the next zigzag.

Row 81 sets the second-pass outer values of west and east lane edges that leave the tile and carry zero to
ones. A lane presents them wherever its node is in the tile, because the banks keep no border slot for a side
that carries zero. The PE takes them into the second-pass recursion, sum and norm of those edges and into the
belief of second-pass beats, for which belief_valid is low. The bank write masks leave those edges' messages
out, but their norms are captured and written to the norm ring with the others. A later zigzag reads a
captured or ring norm only for a lane edge whose node across lies in the tile, which never holds for an edge
that leaves it. That rule rests on the zigzag order of the core's planner and the timing of its sequencer, so
the proof takes it as an assumption on the group's zigzag fields, and dgv_np_array_checker asserts it in every
simulation run (a_norm_source, section 4.2). No test can kill the row, because the specification leaves these
values undefined (section 2.3). Two SymbiYosys setups of its own (dv/mutants/eqy/row81.sby and row81.pe.sby)
prove it equivalent at the values that are read, by k-induction.

* row81.pe.sby (dgv_pe_zero_proof.sv) holds one dgv_np_lanes of two lanes, so that both PEs share the real
  beat decode. The beats are whole zigzags as in row75.sby, and both PEs start in the same state. Lane 1
  takes messages that may differ from those of lane 0 on an edge of the zigzag's zero mask (edge_zero, taken
  with the first beat) in a second-pass beat, and on any edge in a cycle without a valid beat or in reset,
  when a beat that the reset stops may still be presented. It proves that the output messages of valid beats
  are equal except on those edges of second-pass beats, that the sums from which the norms are formed are
  equal except on the edges of the zigzag's zero mask, and that the beliefs of first-pass beats and every
  register that outlives a zigzag are equal. The norm products are cut, as in row75.pe.sby.
* row81.sby (dgv_np_group_zero_proof.sv) holds the original group with its PEs, cost RAMs, seed expansion and
  macros as black boxes with free outputs. It restates where row 81 changes a lane message and asserts that
  every change lies within what row81.pe.sby allows. From that result it marks the write-back messages and
  the norms that may differ, follows the marked norms through the capture register, the ring writes and the
  prefetch reads, and asserts that no PE takes a marked norm, that no bank write and no sender norm takes a
  marked value, and that no record beat written to a record RAM holds a marked value at a d below L. The
  core replaces the values at d of L and above with the norm and zero padding.

Together they show that the group's bank writes, the messages of valid beats on every edge outside the zero
mask, the norms that the PEs take, the sender norms, the record beats below d = L and the beliefs with
belief_valid high equal those of the original. As for row 75, values of beats with valid low are not
compared.

row81.sby makes the assumptions listed below, beside the beat stream of row75.sby. The group index is tied
to a constant by dgv_np_array. The other three are the assertions a_tile_held, a_norm_source and
a_record_control of dgv_np_array_checker, which check them for every group in every nodeplane, engine and
top-level run, from the cycle in which the core reports the groups ready. They held in make test
SUITE=nodeplane, in make test TEST=top_tile_edge_groups and TEST=top_util_hier, and in the engine tests
engine_tile_edges, engine_heights_ns and engine_t32_l16_hops16. On 7201693 they held again in make test
TEST=nodeplane_export_t8_l64. None of them has been proved on the core.

======================  ==================================================================================
assumption              rule
======================  ==================================================================================
group index             The group index is constant.
tile                    The tile constants at the group's port change only in a cycle in which the group
                        reports idle and holds no beat at its port or at S2 (section 4.8.4).
norm source             At a zigzag's first beat, a lane edge that takes its norm from the capture register
                        or the prefetched ring entry takes it from a zigzag whose node in that lane had that
                        edge inside the tile, that is col_ok and west_in (east_in) of that zigzag for the
                        lane's column.
record control          The capture flag is set for exactly the valid second-pass write-back beats. A west
                        record beat is written at the end of each group of eight values in the pass
                        direction (or at L − 1), with the beat's address, and an east beat a cycle later.
                        Record beats and sender norms are taken only on a side that does not carry zero.
======================  ==================================================================================

The setups and what each assumes are listed below. Each assumption is written in its setup with the rule of
the specification that it rests on. The run times are those of make prove MUTANT=75 and make prove
MUTANT=81 on 7201693, the tree with the store's one beat struct (np_beat_t) and the north border copy in
dgv_np_north_copy, in seconds of wall-clock and processor time. The setups built on that tree unchanged.
The two runs shared the eight-core machine at a load average of about 6 to 7. make prove MUTANT=75 took
130 s and 86 s of processor time in all, and make prove MUTANT=81 took 319 s and 357 s. The processor time
of a setup can exceed its wall time, because its base case and induction step are solved at once.

==================  ==========================================  ===================================  ==========  =============
proof               assumes                                     compares                             depth       wall, CPU s
==================  ==========================================  ===================================  ==========  =============
row75.sby           a trace that starts in reset, valid low     copy words at one free address,      unbounded   2, 2
                    in reset, valid beats in whole zigzags      original against row 75, where a     (k-
                    (L first-pass beats over every d, then      lane reads them                      induction,
                    L second-pass beats back at once, last                                           12 steps)
                    on the final beat), L from 16 to 128 and
                    set per zigzag, other fields free
row75.pe.sby        both PEs in the same state at the start,    PE state, messages of valid beats,   unbounded   126, 83
                    messages that differ only on bypass or      beliefs of valid first-pass beats    (k-
                    invalid second-pass beats                                                        induction,
                                                                                                     2 steps)
row81.sby           the beat stream of row75.sby, a constant    norms that the PEs take, bank        unbounded   178, 159
                    index, tile constants held while the        writes, sender norms and record      (k-
                    group is busy, and the norm-source and      beats below d = L, original against  induction,
                    record control rules                        row 81                               12 steps)
row81.pe.sby        both PEs in the same state at the start,    PE state, messages of valid beats    unbounded   140, 196
                    whole zigzags, messages that differ only    outside the zero mask, sums of the   (k-
                    on zero-mask edges of second-pass beats     norms, beliefs of valid first-pass   induction,
                    or without a valid beat                     beats                                4 steps)
==================  ==========================================  ===================================  ==========  =============

np_array runs in dv/mutants/ci_units.list now that every row is killed or proved.

Rows 100 to 102 were drawn over the north border copy with draw.sh 4 7517
nodeplane=np_north_copy.sv:nodeplane_export_t8_l64 once the copy had moved out of the lane groups, and
committed before they ran. The operators applied to three of the file's nine logic lines. make mutants
MUTANT=id killed each of them with nodeplane_export_t8_l64, and each run took 15 to 19 s of wall-clock time
and 18 to 22 s of processor time with the other objects in the object cache. Row 100 inverts the reset of the
copy's stage-2 valid bit, so the copy holds no valid beat once it leaves reset, and a_copy_beat of
dgv_np_north_copy_checker fails. Row 101 also reads on first-pass beats and on beats with valid low, and row
102 also writes on beats with valid low. Like row 75 in the group, neither changes a word that a lane reads,
and a_copy_enables, which compares the copy's enables with those of the south copy of group 0, catches both.

make mutants-ci MUTANT_JOBS=3 killed all 37 rows of the eight units in CI in 801 s on a shared eight-core
machine. Rows 66 to 74 were added later and run one at a time with make mutants MUTANT=id. The 17 rows of the post, pe, select and boundary units alone took 200 s, measured with
dv/mutants/ci_units.list cut to those units. The eight CI rows of selection (31, 34, and 58 to 65 less the
two that do not build) took 352 s with make mutants-ci MUTANT_JOBS=1 and a table cut to those rows
(MUTANT_TABLE), on the shared machine at a load average of about 45.

7 Formal proofs
===============

The ordering, ownership, loss and progress rules of the control units, which simulation checks least easily, are
also proved with SymbiYosys. Each proof reads the RTL and its bound checkers through the read_slang front end of
Yosys, so the properties proved are the concurrent assertions of the rtl/dgv_*_checker.sv and
rtl/dgv_*_props.sv files that also run in both simulators. A harness in dv/formal instantiates the unit at a
small size and drives its inputs freely within the environment rules of section 7.5.

make formal runs every line of dv/formal/proofs.list (an .sby file, its task, the unit and its sizes) through
dv/formal/run.sh. The runs are independent and single-threaded, and FORMAL_JOBS of them (the number of
processors by default) run at once, longest first. A run that is still going after FORMAL_TIMEOUT seconds
(1200 by default) is stopped. The script prints a summary table with the mode and depth of every run, writes it
to build/formal/summary.txt, and fails unless every run passed. A failed or undecided proof, an unreached
cover statement, a time-out, a crash and a missing .sby file or result all count as failures. PROOF=name runs
one .sby file or one task (fifo, regs_proof).

7.1 Proofs
----------

The runs and their last results are listed below, and dv/formal/proofs.list gives the sizes of each. Every
proof has a cover run beside it, which must reach each cover statement of the unit's checkers within its
depth, so that a proof cannot pass because its assumptions exclude the interesting behaviour. A bounded proof
covers every behaviour of the given number of cycles after reset. Every run uses SymbiYosys's smtbmc engine
with the Bitwuzla solver, except arb_rr_proof, which uses ABC's PDR, and dma_write_bursts, which uses the
Yices solver. The times are wall-clock and processor seconds on an eight-core machine shared with other jobs,
so the processor time is the figure to plan with.
The last column names the make command that measured them:

- A: make formal FORMAL_JOBS=2, the whole list as it stood before the write DMA invariants;
- B: make formal PROOF="dma_write_order dma_write_routing dma_read dma_hazard" FORMAL_JOBS=2, at a load
  average of about 20;
- C: make formal PROOF="dma_write_proof dma_write_response dma_write_cover" FORMAL_JOBS=2, at a load
  average of about 20, whose dma_write_proof was stopped when the run was split as below;
- D: make formal PROOF="dma_write_stream dma_write_proof" FORMAL_JOBS=2, at a load average of about 20;
- E: make formal PROOF=dma_write_bursts, at a load average of about 12.

==================  =============  ======================  ================  =====  ======  =======  ======  ========
run                 unit           mode                    engine            depth  result  wall, s  cpu, s  measured
==================  =============  ======================  ================  =====  ======  =======  ======  ========
regs_proof          dgv_regs       unbounded, k-induction  smtbmc bitwuzla   4      pass    8        6       A
regs_cover          dgv_regs       cover                   smtbmc bitwuzla   30     pass    358      299     A
sched_tiles         dgv_sched      bounded                 smtbmc bitwuzla   48     pass    412      327     A
sched_length        dgv_sched      bounded                 smtbmc bitwuzla   64     pass    281      139     A
sched_timing        dgv_sched      bounded                 smtbmc bitwuzla   52     pass    175      85      A
sched_faults        dgv_sched      bounded                 smtbmc bitwuzla   32     pass    196      92      A
sched_cover         dgv_sched      cover, no trace         smtbmc bitwuzla   70     pass    215      106     A
dma_write_stream    dgv_wdma       bounded                 smtbmc bitwuzla   12     pass    615      226     D
dma_write_bursts    dgv_wdma       unbounded, k-induction  smtbmc yices      2      pass    201      199     E
dma_write_proof     dgv_wdma       unbounded, k-induction  smtbmc bitwuzla   2      pass    80       21      D
dma_write_order     dgv_wdma       unbounded, k-induction  smtbmc bitwuzla   2      pass    840      250     B
dma_write_response  dgv_wdma       unbounded, k-induction  smtbmc bitwuzla   2      pass    32       10      C
dma_write_routing   dgv_wdma       unbounded, k-induction  smtbmc bitwuzla   3      pass    72       11      B
dma_hazard_proof    dgv_rdma/wdma  unbounded, k-induction  smtbmc bitwuzla   2      pass    322      64      B
dma_read_proof      dgv_rdma       unbounded, k-induction  smtbmc bitwuzla   2      pass    136      48      B
dma_hazard_cover    dgv_rdma/wdma  cover                   smtbmc bitwuzla   14     pass    130      48      B
dma_write_cover     dgv_wdma       cover                   smtbmc bitwuzla   12     pass    37       15      C
dma_read_routing    dgv_rdma       unbounded, k-induction  smtbmc bitwuzla   3      pass    27       11      B
dma_read_cover      dgv_rdma       cover                   smtbmc bitwuzla   16     pass    62       29      B
arb_rr_proof        dgv_arb_rr     unbounded, PDR          abc pdr           -      pass    1        0       A
arb_rr_cover        dgv_arb_rr     cover                   smtbmc bitwuzla   12     pass    1        0       A
fifo_proof          dgv_fifo       unbounded, k-induction  smtbmc bitwuzla   12     pass    1        0       A
fifo_cover          dgv_fifo       cover                   smtbmc bitwuzla   12     pass    1        0       A
==================  =============  ======================  ================  =====  ======  =======  ======  ========

Run A passed all 19 runs of its list in 16 min 48 s of wall-clock time and 1,281 s of processor time. The
longest run, sched_tiles, took 327 s of processor time, and regs_cover, which spends most of its time writing
the traces of its reached covers, took 299 s. Runs B and C, on the present tree, took 486 s of processor time
for their nine finished runs, run D 247 s for its two, and run E 199 s for its one. Of these the longest,
dma_write_order, took 250 s. Run A was not repeated on the present tree, whose list holds 23 runs, so the
whole step has no figure of its own. The DMA proofs changed since run A in their harness and checkers, and run
A's figures for them (dma_read_proof 54 s, dma_hazard_proof 24 s, dma_write_cover 10 s of processor time) were
taken at a lower load than runs B to D.

The FIFO, arbiter, register, read DMA and hazard proofs cover every reachable state, and so do the write
DMA's AW and table rules, response order, B routing, response accounting and W stream rules (dma_write_proof,
dma_write_order, dma_write_routing, dma_write_response and dma_write_bursts). The register and DMA proofs
close by k-induction at depths of 2 to 4, with the invariants of section 7.7. dma_write_bursts proves every
rule of dma_write_stream except the beat buffer accounting (a_beat_count and i_write_beats) and a_w_no_gap,
whose induction step needs that accounting. Those three and the scheduler proofs are bounded at the depths
given, and a bounded proof covers only the behaviours of that many cycles after reset. dma_write_stream checks
all of the W stream and beat buffer rules together within 12 cycles. The scheduler's attempts are described
in section 7.3.

The attempts at an unbounded proof of the whole of dma_write_stream are listed below. Two earlier runs by
k-induction at a depth of 2 with Bitwuzla, of 12 to 21 minutes at a load average of about 20, did not close
either. Each attempt below ran alone with make formal PROOF=dma_write_stream and the task changed as given, at
a load average of 8 to 23, and every one ended at the limit of 1,200 s or was stopped before it, undecided.
From the second attempt on, the read DMA is cut from the model, which only frees the hazard inputs of the
write DMA.

=======  ============  =====  ================================================  =======  =============================
attempt  engine        depth  lemmas added                                      wall, s  where it stopped
=======  ============  =====  ================================================  =======  =============================
1        abc pdr       -      none                                              1,200    43 of the 67 assertions
                                                                                         proved, among them the FIFO
                                                                                         flag, count and handshake
                                                                                         rules and the reset rules,
                                                                                         with every table, W stream,
                                                                                         beat and harness invariant
                                                                                         open
2        smtbmc yices  2      none                                              1,200    base case passed, induction
                                                                                         step undecided
3        smtbmc yices  2      the beats of each client's unstarted table        823      stopped, induction step
                              entries are its burst length times their number            undecided
4        smtbmc yices  2      running sums of each client's unstarted table     1,200    induction step undecided
                              beats below every slot, the beat count against
                              them, and bounds of 16 on the beat counts
5        smtbmc yices  3      those of attempt 4                                909      stopped, induction step
                                                                                         undecided
=======  ============  =====  ================================================  =======  =============================

The lemmas of attempts 3 to 5 were harness assertions about its own environment, in which every request of a
client has the client's length, and they are not kept. Runs of the same task with rules taken out, started
with sby alone under limits of 5 to 15 minutes, show where the difficulty lies. Without a_beat_count,
i_write_beats and a_w_no_gap the task closes at a depth of 2 in 237 s of wall-clock time and 209 s of
processor time, and this is dma_write_bursts. With a_beat_count and i_write_beats put back it was undecided
after 6 minutes. The beat rules alone, without the tracked-burst rules, were undecided after 10 minutes both
with the lemma of attempt 3 and one for the whole beat count, and with the running sums of attempt 4. Without
a_beat_count the induction step fails within seconds, because the count of complete requests in a beat buffer
(complete_q) can then wrap, so i_write_beats needs the bound that a_beat_count gives.

7.2 Properties
--------------

The properties of each proof run are listed below. The checkers named rtl/dgv_*_props.sv hold the rules that
span a unit's ports end to end. The memory-port checker (dgv_dma_props) is bound to the top level, to the read
DMA testbench and, in the proof, to the flat wrapper of both DMAs, because no single DMA sees both the AR and
the AW channel.

==============  ==============================================================================================
run             properties
==============  ==============================================================================================
regs_proof      AXI4-Lite responses held until taken, one response for each request, one request at a time,
                no write response before the descriptor check ends, interrupt output, queue and record counts
                in range, a job taken from the queue only with a record free (R10), descriptors leave the
                four-entry queue in submit order (a_token_queued, a_token_running), abort held and empties
                the queue, start held until taken, shadow set stable from start until done, every job that
                starts gets exactly one completion record, pushed when its done arrives, the record count
                moves only by pushes and pops, a COMP_ID read of the tracked record at the head returns its
                job ID and status (a_record_read), and the invariants of section 7.7
sched_tiles     a tracked tile (level, outer iteration, row, column) is issued at most once, only when the job
                has it, and exactly once by the end of a job that ends OK, and the engines are left empty for
                at most the stall limit of section 7.3
sched_length    a job ends within the bound of section 7.3 under fixed engine timing
sched_timing    a tile-based job ends within the bound of section 7.3 under free engine timing
sched_faults    the rules of sched_tiles with read errors, write errors and aborts at any time
dma_read        hazard hold before the AR load, no AR over an issued write, AR held and stable, AR fields, IDs
                and page, idle, the refill, hold and flush rules of the head and spare registers, and the
                invariants of section 7.7
dma_read        R routing and error, whose two-cycle history needs a third induction step
(routing)
dma_hazard      on the memory port alone, no AR overlaps an AW that is up, and no AR overlaps a write from its
                AW valid until its B response (a_read_after_response), with the rules of dma_read and the
                invariants of section 7.7 as lemmas
dma_write       AW held and stable, AW fields and page, no AW over a waiting read, the table's issued entries,
                and the table, range and buffer invariants of section 7.7
dma_write       W held and stable, W beats of each burst matching AWLEN, no W gap within a burst, idle, and
(stream)        the W stream and beat invariants of section 7.7
dma_write       the rules of dma_write (stream) except a_beat_count, i_write_beats and a_w_no_gap
(bursts)
dma_write       responses to each client in its request order and one for each request (a_done_expected,
(order)         a_token_open, a_token_done), with the write table invariants as lemmas
dma_write       B routing and error (a_done_delivered, a_done_source, a_error_raised, a_error_source), whose
(routing)       two-cycle history needs a third induction step
dma_write       the B response of every write chosen for AW goes, two cycles later, to exactly the client
(response)      whose request it was, and only after the write's AW (a_response_owner, a_response_after_aw)
arb_rr          one-hot grant to a requester, a waiting requester granted within 4 taken grants
fifo            handshake rules, count, flags and pointers, a tracked word kept, in order and intact
==============  ==============================================================================================

dma_hazard states the rule of the interface specification (section 7.2, IDs and ordering) on the AXI4 port
only, so it does not depend on how the read DMA orders the reads behind a held one.

7.3 Scheduler bound
-------------------

A stall is a cycle of the tile phase (level setup and run) in which neither engine holds a command or a tile.
With nothing in flight every dependency of the next tile has finished, so stalls come from the scheduler alone.
dgv_sched_props limits them per job to

    S = 4 + 4 · (levels run) + 4 · (outer iterations summed over the levels run)

(a_stall_limit), where a block-based job counts one iteration per level. When every engine takes a command
within A cycles and finishes each tile within E cycles of the one before, a job of N tiles therefore ends
within S + N · (A + E) + C cycles of its start, where C = 6 + P covers the finish and a post-pass whose units
each take at most P cycles. The proof job is hierarchical with two levels and two outer iterations at each, on a
48x100 frame with tiles 32 (level 0) and 16 (level 1) wide and an overlap of 4, so level 1 has 2x1 and level 0
has 2x2 tiles: S = 28 and N = 12. sched_tiles and sched_faults take A = 1 and E = 2, with engines free to be
faster. sched_length takes A = 0 and E = 2 exactly and P = 2, for a bound of 60 cycles, and runs to a depth
of 64 with jobs started back to back from reset, so the first job lies wholly inside the proof.

sched_timing proves the bound with free engine timing. Its job is tile-based, so it runs level 0 alone with two
outer iterations of 2x2 tiles, and N = 8 and S = 16. Each engine takes a command within A = 1 cycle of waiting
and finishes each tile within E = 2 cycles of the one before, at any time inside those limits, and the post
units end within P = 2 cycles, for a bound of 16 + 8 · 3 + 8 = 48 cycles. Jobs start back to back from reset
and the run goes to a depth of 52, so the first job lies wholly inside the proof. The 12-tile job of
sched_length would need a depth of 76 under free timing, which was not run. The specification sets no
job-length limit of its own, so the bound above is the verification's.

Two attempts to make the job-length proof unbounded did not close, so sched_length and sched_timing stay
bounded at 64 and 52 cycles. A step of k-induction longer than the job bound must hold a job start, so with an
idle scheduler holding nothing the step reduces to a job run from reset. The first attempt tried to prove
sched_timing that way at a depth of 52, with the walk, tag and idle rules of section 7.7 as harness lemmas. In
10 minutes on a machine with a load average of about 20 its base case reached step 19 and its induction step
came down from step 52 to step 43, and it was stopped, which is already more than a CI run can give it. The
second attempt tried to prove the walk, tag and idle rules alone by k-induction at a depth of 3. The first two
counterexamples to the step asked for further rules (the level between the job's finest and coarsest, the
outer count of the level, an error or abort leading only to the drain), and the third showed a reachable state
that the idle rule excludes. A cover statement added to a copy of the sched_faults harness, which is not kept,
reached it from reset in 10 cycles. A tile command that waits for its engine when an error or abort arrives is
held through the drain, and in the done cycle, when the flush has ended and the register is not yet cleared,
cmd_valid was high again, so an engine could take a tile of the ended job. The register is now cleared with
the flush, and a_no_command_at_done in the scheduler's checker flags the case (doc/known_issues.rst). The engine and
post models of the harness are therefore not idle in every idle cycle, and the rules that the checker states
(section 7.7) leave them out. The harness lemmas of both attempts are not kept in dv/formal.

7.4 Tracked items
-----------------

Ordering and loss are checked on one item at a time. The checker records a tracked item as it enters and counts
the items ahead of it. It asserts that the item stays inside while any are ahead, and that the item is the one
that leaves when none are. A FIFO word, a write request and its response, an AW burst and its W beats, a
write chosen for AW and its B response, a write on the memory port from its AW to its B, a submitted job and a
completion record are tracked this way, and a tile position is tracked by counting its issues. In a proof the prover chooses the item, so the property holds for every
item. In simulation the checker tracks each item that enters while none is tracked. A dropped item shows up as
a wrong item at its place, so a loss is found when a later item leaves within the depth of the proof.

7.5 Environment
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
                  zero. Each write client sends requests of one length and marks the last beat of each,
                  and starts afresh when a flush empties the write DMA's buffers. A
                  write response comes only after its AW and its last W beat, which the harness checks
                  with counts of writes open rather than totals. Write flush is held until the write DMA
                  is idle, and no beats are sent meanwhile. Nothing keeps reads away from writes, so the
                  hazard proof meets every overlap the interface allows.
dgv_regs_formal   AXI4-Lite valid and payload are held until ready. Writes go to CTRL, COMP_POP, INT_STATUS,
                  INT_ENABLE and JOB_ID, reads to STATUS, COMP_ID and JOB_ID, and either may go to one
                  unmapped word.
dgv_sched_formal  The descriptor is the fixed job of section 7.3, tile-based in sched_timing and
                  hierarchical otherwise. Start is held until taken, and an abort until the job ends. Each
                  engine takes a command within one cycle of waiting and finishes its tiles in order within
                  two cycles each, and a flush empties it. Post units take their start at once and end
                  within two cycles. The DMAs are idle whenever the engines and post units are. Errors and
                  aborts come only in sched_faults. The raw-map layout is cut from the model, so its
                  outputs are free, because it only gates a post-pass that the job does not have.
================  ===========================================================================================

The register proof reads dv/formal/dgv_regs_check.sv in place of the descriptor check. It answers each check
with any reason code after 1 to 6 cycles, which covers every answer of the real check but not its latency, so
the bound of 256 cycles (a_check_bound) is checked in simulation only.

7.6 Limits of the prover front end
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

7.7 Invariants
--------------

A proof by k-induction shows that the properties hold after any k cycles that keep them, starting from any
state. The step therefore also starts from unreachable states, and the invariants below rule those out. The
invariants on a unit's own signals are assertions of its checkers, so the simulators check them too. The
write DMA checker also reads its request and beat buffers through upward hierarchical names
(dgv_wdma.g_client[n].u_requests), which both simulators and the prover take. Those that reach into the
register and read DMA storage, into the stand-in descriptor check, into several checkers at once or into the
harness's own environment counts are immediate assertions of the harness, written with hierarchical names,
and hold in proofs only. Every invariant is proved in the run that uses it. The proofs also keep the count, flag and pointer rules of the
FIFO checker (a_count_range, a_count_step, a_full_flag, a_empty_flag, a_pointers) for the FIFOs whose
contents they follow, and its reset state (i_reset_state).

The invariants of the register proof are listed below.

=====================  ================  ==================================================================
invariant              where             rule
=====================  ================  ==================================================================
a_write_state          dgv_regs_checker  The write side is in exactly one of collection, descriptor check
                                         and response. Outside collection the address and data are held,
                                         and the check answers only while the write waits for it.
a_write_open           dgv_regs_checker  The open write addresses and words equal the held AW and W.
a_read_open            dgv_regs_checker  One read is open exactly while AR is held or R is valid.
a_queue_pointers       dgv_regs_checker  The queue write pointer is the read pointer plus the count.
a_token_state          dgv_regs_checker  The tracked job is queued or loaded, not both. A loaded job is
                                         running, and after the load cycle the shadow set holds its ID.
a_read_tracked         dgv_regs_props    A COMP_ID read under check is in flight, was taken at COMP_ID and
                                         finds the tracked record at the head.
check stand-in         dgv_regs_formal   The stand-in check is busy or answering exactly while the write
                                         waits for it, and its cycle count matches the checker's.
tracked job, record    dgv_regs_formal   The queue slot of the tracked job holds its ID, the record FIFO
                                         counts as many records as the register block, and the FIFO slot of
                                         the tracked record holds its ID and status.
=====================  ================  ==================================================================

The invariants of the DMA proofs are listed below. A checker's settled flag is low in the cycle after a
reset, when its attempts have not started. The DMA invariants tie it to that reset, which the induction step
cannot see otherwise.

=====================  ================  ==================================================================
invariant              where             rule
=====================  ================  ==================================================================
a_ar_held_slot         dgv_rdma_checker  An AR that waits for arready keeps its slot busy and shows its
                                         range to the write DMA.
a_release_busy         dgv_rdma_checker  The last beat in the R register frees a busy slot that no burst
                                         and no AR holds.
i_settled,             dgv_dma_formal    The checkers settle one cycle after reset, and until then see
i_props_settled,                         their DMA, beat counts and port counts as reset left them.
i_read_reset,
i_write_reset,
i_props_reset,
i_complete_reset
i_reset_state          dgv_fifo_checker  A FIFO whose checker has not settled is empty with both pointers
                                         at zero. Simulation checks the same rule as a_reset_state.
i_pending_range,       dgv_dma_formal    Every queued read and write request ends in its own 4 KB page,
i_request_range                          and its last beat is its first beat plus its length.
i_write_waiting,       dgv_dma_formal    The write waiting for AW is the newest table entry, not issued,
i_waiting_len                            with the range and length of the entry.
i_table_entries,       dgv_dma_formal    The table holds the entries from its head to its tail, each in its
i_table_range                            own page. Every entry but the one waiting for AW is issued.
i_table_open           dgv_dma_formal    Writes open on the port, the AW register and the B register add up
                                         to the issued entries, and the harness counts the same writes.
i_aw_entry,            dgv_dma_formal    The AW register holds the newest issued entry, and the write that
i_tracked_entry                          the memory-port checker tracks is the issued entry as many places
                                         behind the head as responses are ahead of it.
=====================  ================  ==================================================================

The harnesses read the queue entries through the package types dma_read_request_t and dma_write_request_t,
which both DMAs also use, so a changed request layout changes the harness with it.

The invariants of the write DMA proofs are listed below. From its head the write table holds the write whose
B response was taken, the writes open on the port, the write in the AW register and the write waiting for AW,
in that order, and the W stream has started every write before w_next_q.

=====================  ================  ==================================================================
invariant              where             rule
=====================  ================  ==================================================================
a_table_entries        dgv_wdma_checker  The table's valid entries run from its head to its tail, and all
                                         but the write waiting for AW are issued.
a_table_open,          dgv_wdma_checker  The writes open on the port, the B register, the AW register and
a_write_waiting                          the waiting write add up to the table entries, and the waiting
                                         write is the newest.
a_waiting_range,       dgv_wdma_checker  The waiting write and the AW register hold the range and length
a_aw_entry                               of their table entries.
a_table_range,         dgv_wdma_checker  Every table entry and every buffered request ends in its own 4 KB
a_request_range                          page, and its last beat is its first beat plus its length.
a_w_state              dgv_wdma_checker  The W stream lies between head and tail and never passes the
                                         waiting write. A beat held in the W register is the last of its
                                         burst or belongs to the burst being streamed, and a new AW is for a
                                         write whose burst has not started.
a_w_open,              dgv_wdma_checker  The bursts counted after their AW are the held last beat, the burst
a_w_token_place                          being streamed and the issued writes not yet started, and the
                                         tracked burst sits at its place among them with its length and the
                                         beats it has sent.
a_client_open,         dgv_wdma_checker  A client's open requests are its response in the output register,
a_client_token                           its table entries and its buffered requests. The tracked request is
                                         in the buffer at its place until it is selected, then in the table
                                         slot that selection gave it, with its tag and as many entries of
                                         the client ahead of it as the checker counts, and then in the
                                         response register.
a_beat_count           dgv_wdma_checker  A client's beat buffer holds the rest of the burst being streamed,
                                         the beats of its table entries not yet started and the beats of
                                         requests not yet selected.
a_chosen_count,        dgv_wdma_props    The chosen and unissued counts match the table, the tracked write
a_tracked_place,                         sits in the slot its count of responses ahead gives, with its owner,
a_due_place                              issued exactly when its AW was taken, and its response goes from
                                         the B register to the output register of its owner.
i_checker_reset,       dgv_wdma_checker  A checker that has not settled holds the counts that reset left.
i_client_reset                           Simulation checks the same rules as a_checker_reset and
                                         a_client_reset.
i_props_reset          dgv_wdma_props    The same for the response counts (a_props_reset in simulation).
i_buffer_settled,      dgv_dma_formal    The client buffers and the response checker settle with the write
i_write_props_settled                    DMA's checker.
i_write_open           dgv_dma_formal    The harness's counts of writes open after AW and after the last W
                                         beat match the table and the W stream.
i_write_lengths,       dgv_dma_formal    Every request, table entry and burst of a client has the client's
i_write_beats                            length, and the beats buffered for requests not yet selected are
                                         whole bursts for the requests whose last beat has come, and the
                                         beats sent of the next.
=====================  ================  ==================================================================

The scheduler checker states the rules below for its tile walks and tags. They hold in every test of make
test SUITE=sched, and no proof uses them yet (section 7.3).

=====================  ==================================================================================
rule                   statement
=====================  ==================================================================================
a_walk_iter            A walking walk holds lo or the iteration after it, in the walk of its parity, and
                       no iteration beyond the level's outer count.
a_walk_position        A walk's position is a whole number of pitches from the level's origin and lies
                       inside the level.
a_tile_walking         A walk shows a tile only while it walks.
a_tag_order            In each engine, prior tags come before the others and released tags before the
                       unreleased ones.
a_tag_place            Every tag in flight that is not prior is of lo or of the iteration after it, and
                       one of the iteration after lo was issued only once the lo walk had passed its last
                       neighbour.
a_lo_range             During the run, lo lies between 1 and the level's outer count.
a_idle_empty           An idle scheduler holds no command, tag, walk or release.
=====================  ==================================================================================

8 Build and CI time
===================

Most of the time of a test run goes into the Verilator builds of the top-level and engine testbenches. Each
engine holds 64 PE lanes and the store's row RAMs, and Verilator writes the code of every instance out
separately, so an engine becomes about 31 MB of C++. tools/run_tests.py verilates each testbench once for all
the tests that use it, in the plain build and in the coverage build alike. It then calls make on the
generated makefile itself, so that the compile jobs of every build and the test runs share the job slots
given by JOBS through make's job server. The build settings are listed below.

========================================  =====================================  ===================================
setting                                   value                                  reason
========================================  =====================================  ===================================
--output-split, --output-split-cfuncs     20000 and 5000 statements              no C++ function holds a whole
                                                                                 engine
--output-groups                           0                                      each file is a job of its own,
                                                                                 so every slot has work
OPT_FAST (generated code)                 -O1 for tb_engine, -O2 for the other   measured build plus run time
                                          testbenches
OPT_SLOW (constructors, initial values)   -O0                                    runs once
OPT_GLOBAL (simulator run-time library)   -O2                                    small, runs all the time
files with a coroutine of 5,000 lines     OPT_SLOW (-O0)                         a testbench process that waits
or more                                                                          on clock edges compiles for
                                                                                 minutes at -O1 (section 8.8)
builds with coverage counters (make       as OPT_FAST above                      one build serves the tests and
test and the mutant copies)                                                      the report (section 8.2)
runner's --coverage builds (no longer     -O1 for tb_top, tb_select and          measured build plus run time
used by make)                             tb_nodeplane, -O0 for the others       (sections 8.5 and 8.8)
OBJCACHE                                  ccache, cache in build/ccache          a mutant's copy compiles only the
                                                                                 files that its fault changes
========================================  =====================================  ===================================

Every C++ compile of a Verilator build goes through ccache when it is installed, and .ci/run installs it.
Paths below the tree are hashed relative to the object folder (CCACHE_BASEDIR is the tree), and the copy of a
mutant places its object folder at the same depth, so a copy's compile of an unchanged file is a hit on the
object of the test build. The generated headers and the precompiled header are written just before they are
used, so the cache is set to compare them by content rather than by time stamp. Without ccache the runner
compiles as before, and a missing or empty cache folder only costs the misses.

The generated C++ of a mutant's copy was compared with that of the tree for row 2 (dgv_sched). Only the
root file that holds the changed statement and the generated makefile, which names the absolute include
folders of the copy, differ. A mutant that changes the signals of its module, or lets Verilator remove one,
can also change the root header and the precompiled header, and then every file of that testbench is
compiled again.

The optimization level was chosen per testbench from the figures below, which are CPU seconds of one process.
-O1 compiles the generated code in about 0.6 times the CPU time of -O2, and the tests run 1.5 to 1.7 times
longer. The engine tests are short, so over the engine suite the two levels come out about even and the
shorter build is kept. The top-level tests take about ten times the CPU time of their build, so that
testbench stays at -O2. Splitting the functions did not slow the tests down.

==================  ======================  ==============  ==============  ==============
test                testbench               before, -O2     after, -O2      after, -O1
==================  ======================  ==============  ==============  ==============
engine_t8_l64       tb_engine               13.2                            20.4
engine_tile_long    tb_engine               30.9                            47.3
top_block_t4_l128   tb_top                  13.8            13.8            23.3
==================  ======================  ==============  ==============  ==============

Hierarchical verilation of the PE was tried and is not used. Verilator 5.052 does not substitute a
hierarchical block that has a parameter port, and dgv_pe has one (BypassBeats). In a trial copy with the
port made local the block was substituted, but the library wrapper makes every PE output depend on every
PE input. That closes a false combinational loop through the PE interface (UNOPTFLAT) in the PE testbench.

8.1 Build times
---------------

The build times before and after the change are listed below. They were measured on 2026-12-20 on the shared
eight-core machine while the other work of the project ran on it, so the CPU time (user and system) is the
figure to compare, and the load average is given beside the wall time. The build of the runner is its
build step run alone with the options of the time. After the change the figures are the build line that the
runner prints. The top-level suite was run once with the trial -O1 build and once with the -O2 build
that is kept.

==========  ==================  ==============================  =====  =======  ======  ============
testbench   build               measured by                     slots  wall, s  CPU, s  load average
==========  ==================  ==============================  =====  =======  ======  ============
tb_top      before, -O2         build of the runner             2      1682     1364    28
tb_engine   before, -O2         build of the runner             2      2068     615     25 to 34
tb_engine   after, -O1          make test SUITE=engine JOBS=3   3      329      248     23 to 26
tb_top      after, -O1 (trial)  make test SUITE=top JOBS=3      3      473      281     23 to 26
tb_top      after, -O2          build of the runner             2      750      474     21 to 26
tb_top      after, -O2          make test SUITE=top JOBS=3      3      224      394     11 to 16
==========  ==================  ==============================  =====  =======  ======  ============

The suite runs after the change are listed below, on 2026-12-20 on the same loaded machine. Every test passed
except engine_random_3, a known failure.

===============================  ========  =====  =======  ======  ============  ==================================
run                              tb_top    slots  wall     CPU, s  load average  slowest tests, s
===============================  ========  =====  =======  ======  ============  ==================================
make test SUITE=engine JOBS=3              3      7:36     480     23 to 26      engine_tile_long 60,
                                                                                 engine_random_1 40
make test SUITE=top JOBS=3       -O1       3      31:42    3135    13 to 25      top_random_post 379,
                                                                                 top_random_block 326,
                                                                                 top_hier_k2_three_levels 281
make test SUITE=top JOBS=3       -O2       3      13:19    1946    4 to 16       top_accuracy_hier 135,
                                                                                 top_random_post 133,
                                                                                 top_util_hier 129
===============================  ========  =====  =======  ======  ============  ==================================

8.2 CI
------

.ci/run installs what it needs and runs the seven steps below. Each step's log and time are printed at the
end, and CI fails if any step fails. The parallel jobs follow the number of cores that the run is given
(nproc, which honours taskset). On four cores or more, a quarter of them run the proofs beside the tests
from the start, with lint and synthesis lint after the proofs, and the other cores run the test, second
simulator, coverage and mutant steps. On fewer than four cores no step runs beside another. Lint and
synthesis lint run first, and the proofs last with every core.

=============  ===============================================  ==============================================
step           command                                          runs
=============  ===============================================  ==============================================
lint           make lint                                        first, or after the proofs on four cores or
                                                                more
elab           make elab                                        after lint
test           make test JOBS=<n> PRUNE=1                       in the foreground
test-team-sim  make test-team-sim JOBS=<n> PRUNE=1              after test
coverage       make coverage                                    after test-team-sim
mutants        make mutants-ci MUTANT_JOBS=<n>                  after coverage
formal         make formal FORMAL_JOBS=<f> FORMAL_TIMEOUT=1800  last, or beside the tests on four cores or
                                                                more
=============  ===============================================  ==============================================

make test builds each testbench once with line, branch and cover-point counters, at the optimization of its
test build (section 8), and runs both the tests of dv/tests/ci.select and those of the two selections of
dv/coverage on those builds. make coverage then merges the data that these runs left and checks it, so no
testbench is built or run a second time for the report. It fails when a test of that run failed or left no
data, and it runs make test first when there is no such run. The summary of .ci/run gives the processor time
(user and system) of every step that runs in the foreground.

On c cores, n is c and f is c below four cores, and f is c / 4 (rounded down) and n is c − f from four cores
on. Eight cores give six test jobs and two proof jobs, and two cores give two of each, one step after the
other. The wall-clock limit of a test is 1200 s, or its own limit in its list line where that is larger,
that of a mutant's test 300 s, and that of a proof 1800 s. A test or proof that runs past its limit fails.

In the two-core run of section 8.2.6, at a load average of 11 to 13, the longest test took 216 s of
wall-clock time (top_random_edge_groups, which has since left CI) and the longest proof 307 s (sched_tiles),
and the whole formal step 639 s. The proof limit is thus about six times the longest proof there, and three
times on a machine twice as slow, and the test limit more than five times the longest test.

The proof limit comes from the two-core run of section 8.8 (commit 0d4935f, taskset -c 6,7), in which all 22
proof runs passed in 2,617 s of wall-clock time and 2,465 s of process time between them, two at a time
beside lint and the test builds on the same two cores. The longest run of section 7.1 took 327 s of
processor time (sched_tiles), and the longest wall-clock time there was 840 s (dma_write_order, two proofs
at a time at a load average of about 20). On two cores of their own the proofs run two at a time, each on a
core, so 1800 s is more than five times the longest processor time and twice the longest wall-clock time
measured under load. The limit assumes a machine without other heavy work. On the shared machine at a load
average of about 28, regs_cover took 338 s of process time and 2,406 s of wall-clock time (make formal
FORMAL_JOBS=2 under taskset -c 6,7, 2026-12-22), and would have failed there. Most of that time went into
the trace files of its three reached covers, which the solver writes whatever the VCD options of the .sby
file.

8.2.1 What CI runs
..................

The test step runs the 134 tests of dv/tests/ci.select and the 39 tests of dv/coverage/units.select and
dv/coverage/top.select, 173 tests in fourteen builds with coverage counters, and the coverage step reports on
their data. Together they run every unit testbench, the engine at its default ChainHops of 2 and 40 of the 93
top-level tests, 36 of dv/tests/ci.select and four of dv/coverage/top.select. A test left CI only for its
length, and only where CI keeps another test of the same feature, corner case or cover point. The engine
builds at ChainHops 1 and 16 are the exception, because each is a build of its own, and the ChainHops
parameter is tested in make regress. make regress (section 8.9) runs every list.
Every unit testbench that a mutant of CI builds keeps tests in the test step, so that the mutant copies take
the objects of that build from the object cache (section 8.3).

The top-level requirements and the CI tests that exercise them are listed below. Each also runs in make
regress.

=========================================  ===========================================================
requirement                                CI tests
=========================================  ===========================================================
widths that are not a tile multiple        top_block_odd_size (200x90, TW = 64), top_tile_edge
                                           (150x99, TW = 56)
odd coarse-level sizes                     top_random_all (hierarchical jobs of 84x62 at half
                                           resolution and of 165x42 with three levels)
L = 128 at T = 4                           top_block_t4_l128
L = 16 at T = 32                           top_block_t32_l16
disparities beyond x at the left edge      top_block_left_edge
message saturation, flat texture           top_block_flat
message saturation, maximum cost           top_block_max_cost
AXI error with another job queued          top_read_error, top_write_error and their DECERR variants,
                                           top_held_export_error, top_held_map_error,
                                           top_held_read_error, top_held_command_error
error or abort at a tile's end             top_flush_error_tile_end, top_abort_tile_end (section 4.3)
reset in mid-traffic                       top_reset_submit, top_reset_read, top_reset_write
abort                                      top_abort, top_held_abort, top_held_command_abort
tile-based and hierarchical jobs, seeds    top_tile_k2_ov0, top_tile_128x32, top_half_res_hier,
                                           top_random_all, top_boundary_scoreboard
slow write port and held responses         top_write_pressure_block, top_held_command_abort
census windows 5x5, 7x7 and 9x7            top_block_census_5x5, top_block_census_7x7,
                                           top_block_census_9x7
post-filter and half resolution            top_block_post_pass, top_block_half_res,
                                           top_half_res_hier, top_half_res_luts
utilization of at least 85 %               top_util_hier
=========================================  ===========================================================

The cover points of the test plan are hit by the coverage step, which checks them with the line and branch
minimums of every unit (section 6.1). The accuracy targets are checked by the model's accuracy program in
make -C dv/model check and, at the top level, by top_accuracy_block and top_accuracy_hier_textured in the
test step and top_accuracy_hier in make regress (section 5). The other utilization figures (top_util_block,
top_util_hier_l16_t32 and top_util_hier_l16_t4) are also measured in make regress.

The second simulator runs the sixteen tests of dv/tests/team_sim.select, one test of each of its twelve
unit and model testbenches and four top-level tests: top_regs, top_block_64x32, and top_held_abort and
top_held_command_abort, which section 4.3 reports in both simulators. It ran 29 tests before, twelve of them
at the top level.

Every test of the lists was run on 2026-12-22 on the shared machine (taskset -c 2-7) at a load average
of 20 to 30. The 172 unit and model tests ran with tools/run_tests.py --jobs 2 --prune and a selection of
every list but the top level's, in 704 s of processor time for the tests and 800 s for the builds, which
took part of their objects from a shared object cache. The 76 top-level tests ran three at a time on a
tb_top build that tools/run_tests.py had made of the same RTL and testbench, in 2,303 s. Every test passed
but top_tile_edge_groups, the known failure (62.1 s). The 40 top-level tests of the test step took 616 s
and its 109 unit tests 287 s, and the tests that left CI for the coverage step took 114 s. The tests that
run in make regress only are listed below with their processor time in that run, 53 that left CI and the
five tests that dv/tests/top_long.list then held. They took 1,618 s at the top level and 372 s in the units.

==================================  ============  =======  ======  ======
test                                testbench     change   CPU, s  result
==================================  ============  =======  ======  ======
engine_random_1                     tb_engine     left CI  23.5    pass
engine_random_2                     tb_engine     left CI  23.2    pass
engine_random_3                     tb_engine     left CI  14.6    pass
engine_tile_long                    tb_engine     left CI  39.0    pass
engine_tile_levels_ov0              tb_engine     left CI  9.3     pass
engine_tile_levels_ov10             tb_engine     left CI  10.7    pass
engine_costbound_l128_t4_r21_hops1  tb_engine     left CI  6.4     pass
engine_heights_ns_hops1             tb_engine     left CI  12.6    pass
engine_tile_levels_ov0_hops1        tb_engine     left CI  10.3    pass
engine_tile_levels_ov10_hops1       tb_engine     left CI  11.2    pass
engine_max_cost_l2_hops1            tb_engine     left CI  4.6     pass
engine_max_cost_l3_hops1            tb_engine     left CI  2.5     pass
engine_max_cost_l4_half_hops1       tb_engine     left CI  1.2     pass
engine_seeded_hier_hops1            tb_engine     left CI  12.5    pass
engine_t4_l128_hops1                tb_engine     left CI  11.4    pass
engine_tile_seeded_hops1            tb_engine     left CI  11.8    pass
engine_export_flush_hops1           tb_engine     left CI  20.8    pass
engine_t32_l16_hops16               tb_engine     left CI  8.9     pass
nodeplane_export_t8_l64             tb_nodeplane  left CI  12.3    pass
nodeplane_export_t32_l16            tb_nodeplane  left CI  15.8    pass
nodeplane_export_t6_l85             tb_nodeplane  left CI  12.6    pass
nodeplane_export_t16_l32            tb_nodeplane  left CI  14.1    pass
nodeplane_export_t30_l17            tb_nodeplane  left CI  13.9    pass
nodeplane_export_t10_l51            tb_nodeplane  left CI  14.5    pass
nodeplane_export_hold_t16_l32       tb_nodeplane  left CI  15.6    pass
nodeplane_export_done_t8_l64        tb_nodeplane  left CI  11.4    pass
nodeplane_export_flush_t8_l64       tb_nodeplane  left CI  12.2    pass
select_random_long                  tb_select     left CI  15.4    pass
top_last_zigzag_abort               tb_top        left CI  97.0    pass
top_block_2048x64                   tb_top        left CI  29.1    pass
top_block_overlap                   tb_top        left CI  7.8     pass
top_block_t8_l64                    tb_top        left CI  10.7    pass
top_random_block                    tb_top        left CI  44.5    pass
top_random_post                     tb_top        left CI  62.8    pass
top_random_interleave               tb_top        left CI  39.3    pass
top_tile_k3_ov6                     tb_top        left CI  11.8    pass
top_hier_max_cost                   tb_top        left CI  18.4    pass
top_tile_k2_ov4                     tb_top        left CI  7.7     pass
top_tile_k3_ov0                     tb_top        left CI  9.2     pass
top_tile_t8_l64                     tb_top        left CI  50.8    pass
top_tile_t4_l128                    tb_top        left CI  59.5    pass
top_tile_t32_l16                    tb_top        left CI  42.2    pass
top_tile_remainder                  tb_top        left CI  9.7     pass
top_hier_k2_three_levels            tb_top        left CI  59.5    pass
top_behind_tile                     tb_top        left CI  81.8    pass
top_slow_export_responses           tb_top        left CI  93.4    pass
top_write_pressure_tile             tb_top        left CI  9.0     pass
top_held_exports                    tb_top        left CI  19.7    pass
top_accuracy_block                  tb_top        left CI  41.4    pass
top_accuracy_hier                   tb_top        left CI  132.0   pass
top_util_block                      tb_top        left CI  41.5    pass
top_util_hier_l16_t32               tb_top        left CI  144.9   pass
top_util_hier_l16_t4                tb_top        left CI  28.3    pass
top_random_all_six                  tb_top        new      82.5    pass
top_random_post_six                 tb_top        new      71.4    pass
top_tile_t32_l16_k3                 tb_top        new      77.5    pass
top_behind_tile_k3                  tb_top        new      98.0    pass
top_slow_export_responses_k3        tb_top        new      136.4   pass
==================================  ============  =======  ======  ======

The 23 tests that left CI after this run are listed in section 8.2.6.

8.2.2 Processor time
....................

The processor time of CI with the selection is estimated below, step by step, from the clean eight-core run
of 2026-12-21 (section 8.8) and the test times measured in section 8.2.1. It was made before any whole run
of .ci/run with the selection, and section 8.2.3 gives the two-core runs that followed it, which took about
half the estimate.

========================================  ==========  ==========  ==================================================
part                                      clean run,  selection,  basis of the estimate
                                          CPU, s      CPU, s
========================================  ==========  ==========  ==================================================
test step, builds                         3,830       2,510       14 builds instead of 15. The engine build at
                                                                  ChainHops 1 leaves (829 s), and the one at
                                                                  ChainHops 2 now takes 445 s (section 8.8).
test step, tests                          4,131       900         measured in section 8.2.1 under load, 616 s
                                                                  for 40 of the 71 top-level tests and 287 s for
                                                                  109 of the 172 unit tests
second simulator                          1,206       450         16 tests instead of 29, four of them at the top
                                                                  level instead of twelve, at the mean of that run
coverage step                             2,961       2,961       unchanged
formal                                    2,434       2,434       unchanged, 22 runs
mutants, lint, elab, model and the rest   2,731       2,731       unchanged
total                                     17,293      11,990
========================================  ==========  ==========  ==================================================

On two cores the steps run one after the other, each with both cores, except lint and synthesis lint, which
take one core for about five minutes at the start. The estimate of each step's wall-clock time below is half
the sum of its processor time and the time in which one core is idle, when a build verilates or links alone
or the last test of a step runs alone. The idle time is a judgement, not a measurement. The lint figure is
that of the two-core run of section 8.8 (309 s), and the rest of the 2,731 s is counted as the mutant step.

=============  ==========  ===========  ==========
step           CPU, s      idle core,   wall, s
                           s
=============  ==========  ===========  ==========
lint, elab     330         330          330
test           3,410       150          1,780
test-team-sim  450         50           250
coverage       2,961       150          1,560
mutants        2,400       100          1,250
formal         2,434       300          1,370
total          11,990      1,080        6,540
=============  ==========  ===========  ==========

The longest chain within a step is the tb_top build of the test step (985 s of processor time, most of it
compiled two files at a time) followed by top_util_hier, the longest top-level test of CI (134 s in the
measurement of section 8.2.1), which ends well inside the test step. The estimate of the whole run is about
109 minutes on two idle cores, above the aim of 90 minutes and with little room below the limit of
120 minutes. The runs of section 8.2.3 took about 55 minutes, because the builds took less than half the
processor time of the clean run of section 8.8 and the mutant and other steps less than estimated.

The selection takes out what can leave CI without losing a feature, a corner case or a cover point. The
coverage step (2,961 s), the proofs (2,434 s) and the mutant, lint and synthesis lint steps (2,731 s) are
left as they were, and together they take about 8,100 s whatever the selection. The following changes would
take more time off and are not made, because each needs a whole coverage or mutant run to show that nothing
is lost, and neither could be run on the loaded machine.

* Running the top-level CI tests in the coverage step's tb_top build (-O1 with counters) and dropping the
  test step's tb_top build. It saves the 985 s build and costs 0.7 to 1.0 times the top-level tests' time
  at -O2 (section 8.5 gives 1.7 to 2.0 times for -O1 with counters). With the 616 s of section 8.2.1 that is
  about 400 s less.
* One build with counters of each small unit testbench, for both the test and the coverage step
  (section 8.5, 800 to 1,000 s). The mutant copies would then have to be built with counters too, because
  they take their objects from the test builds through the object cache, and a copy that misses the cache
  compiles its whole testbench.
* Splitting the 2,731 s of mutants, lint, synthesis lint, the model's checks and the rest into its parts,
  which has not been done, to find which of them can be made shorter.

8.2.3 Two-core runs
...................

.ci/run was run on 2026-12-22 from clean clones of this release's tree, each as taskset -c 0,1 env
HOME=<empty folder> CI=true bash .ci/run, on two cores of the eight-core machine with no layout, synthesis
or other test work on it. nproc gave 2, so every step ran with two jobs, one step after the other. The
step times are those that .ci/run prints, and the processor time is user and system time of the whole run.

=============  ===============================  ===============================
step           c8420f2, wall, s                 d1ff111, wall, s
=============  ===============================  ===============================
lint           59 (passed)                      68 (passed)
elab           2 (passed)                       2 (passed)
test           1,142 (passed, 151 tests)        1,144 (passed, 151 tests)
test-team-sim  66 (passed, 16 tests)            75 (passed, 16 tests)
coverage       731 (passed, 41 tests)           770 (passed, 41 tests)
mutants        571 (failed, row 32 survived)    684 (passed, 55 rows)
formal         699 (passed, 23 runs)            738 (passed, 23 runs)
whole run      3,270 (54 min 30 s), 6,408 s     3,481 (58 min 1 s), 6,825 s
               of processor time                of processor time
=============  ===============================  ===============================

In the first run every step passed but the mutants, where row 32 survived its test on the final RTL
(section 6.2). For the last seven minutes of its formal step six runs of that row with other tests ran on
the other six cores. The row now names a test that kills it (d1ff111), and the second run was made on
that tree with nothing else running on the machine. It passed in every step. The builds took 1,195 s of processor time in the test step and
1,135 s in the coverage step in the first run, and the tests 1,055 s and 307 s.

8.2.4 Earlier runs
..................

The runs below were made with the CI of the release, in which make test ran every list and the proofs ran
beside the tests with as many jobs as the tests.

The whole of .ci/run was timed on 2026-12-20 on an otherwise idle eight-core machine, on the tree that
added the figures below. It passed in 17 min 54 s of wall-clock time and 8,102 s of processor time (7,810 s
user, 292 s system), and its steps took the times below. The proofs, lint and synthesis lint ran beside the
foreground steps, so their times overlap.

=============  ======  =========
step           result  wall, s
=============  ======  =========
test           pass    660
test-team-sim  pass    43
coverage       pass    146
mutants        pass    224
lint           pass    86
elab           pass    9
formal         pass    741
=============  ======  =========

An earlier run of the same day, with the machine shared with other work, took 30 min 51 s. It failed on
coverage (the request mux was in no unit, and two cover points were missed) and on formal (sched_cover ran
past its 1200 s limit while simulating its trace), which the tree above corrects.

A run of .ci/run restricted to two cores (taskset -c 0,1, the other six cores loaded by other work) was made on
2026-12-21 on the tree before the object cache and the shortened tests of sections 8.3 and 8.4. It passed
in 1 h 44 min 1 s of wall-clock time with 12,331 s of processor time (11,914 s user, 417 s system), so it
missed the aim of well under 100 minutes, and its steps took the times below. The test step's builds ended
after 30 minutes, and its top-level tests took 3,736 s between them.

=============  ======  =========
step           result  wall, s
=============  ======  =========
test           pass    3933
test-team-sim  pass    297
coverage       pass    728
mutants        pass    1283
lint           pass    116
elab           pass    12
formal         pass    4111
=============  ======  =========

The object cache and the shortened tests cut the two-core time. A second run restricted to two cores
(taskset -c 0,1, the other six cores again loaded by other work) was made on 2026-12-21 on commit f567882,
which holds the RTL of this release. It took 1 h 12 min 33 s of wall-clock time with 8,655 s of processor time
(8,350 s user, 305 s system). Every step passed but the mutants, where row 41 was reported stale because the
kept registers of the PE had moved its line to one of two identical lines. The row now names its line, and
make mutants MUTANT=41 kills it. The mutant step's time above leaves that one row out.

=============  ======  =========
step           result  wall, s
=============  ======  =========
test           pass    3271
test-team-sim  pass    145
coverage       pass    550
mutants        fail    388
lint           pass    124
elab           pass    14
formal         pass    3268
=============  ======  =========

The whole of .ci/run was then timed on 2026-12-21 on eight cores, on commit 12d27f8 with the corrected row,
while one core ran the 1280x800 job of make framerate-team-sim. It passed in 26 min 49 s of wall-clock time
with 10,709 s of processor time (10,299 s user, 411 s system). mutants-ci killed all 40 rows of the units in
CI, nodeplane included.

=============  ======  =========
step           result  wall, s
=============  ======  =========
test           pass    1090
test-team-sim  pass    101
coverage       pass    255
mutants        pass    163
lint           pass    128
elab           pass    16
formal         pass    1323
=============  ======  =========

A two-core run of that commit was not made.

A CI run on another machine ended in the mutant step when its disk filled. The test, coverage and mutant
builds had left about 13 GB in build/ (the 41 mutant copies 6.8 GB, coverage 2.7 GB, the test builds 2.3 GB).
Each build now deletes its objects and executable after its last test (PRUNE=1, and always in a mutant
copy), and keeps its logs and coverage data. .ci/run prints the free space at its start and the largest size
of build/ during the run.

A third run restricted to two cores (taskset -c 0,1, the other six cores loaded by other work) was made on
2026-12-21 on commit 2d59c79, the first with the pruned builds. It passed in 1 h 17 min 23 s of wall-clock
time with 9,196 s of processor time (8,885 s user, 311 s system), and left 856 MB in build/, 755 MB of them
the object cache. mutants-ci killed all 40 rows.

=============  ======  =========
step           result  wall, s
=============  ======  =========
test           pass    3599
test-team-sim  pass    184
coverage       pass    529
mutants        pass    332
lint           pass    186
elab           pass    16
formal         pass    3725
=============  ======  =========

A run of the next tree, restricted by mistake to six cores, failed only on coverage, because the new
inner-edge function of dgv_np_pkg made the report expect coverage points in that file. The simulator places
a function's points at its branches, and that function has none, so the report now counts a package
function as code only where it branches.

The tree before the last change to the scratch layout's page sum passed on 2026-12-21 on eight cores
(taskset -c 0-7), on commit e826993, in 17 min 48 s of wall-clock time with 7,076 s of processor time, while
one core ran the 1280x800 job of make framerate-team-sim. The final tree was then timed on eight cores on
commit b55879c, while three cores ran make synth. It passed in 16 min 12 s of wall-clock time with 6,825 s of
processor time (6,551 s user, 274 s system), and build/ held 2.6 GB at the most. mutants-ci killed all 40
rows. A two-core run of that commit was not made.

=============  ======  =========
step           result  wall, s
=============  ======  =========
test           pass    686
test-team-sim  pass    47
coverage       pass    159
mutants        pass    80
lint           pass    97
elab           pass    12
formal         pass    764
=============  ======  =========

The figures above were taken with the object cache of earlier runs. From a clean checkout (empty HOME, no
object cache) the landed tree of the release before took 31 min 38 s and about 13,700 s of processor time
on eight cores: builds about 4,100 s (tb_top 843 s and 489 s more for its coverage build, tb_engine 455 and
268 s, tb_nodeplane 320 and 151 s), tests about 6,000 s, and the rest in coverage, formal and mutants.

The tree of this release, with the engine control, the timing changes and the new tests, was run from a
clean clone on 2026-12-21 (commit 15ba50e, before the lint builds of the store and array pair joined), on
eight cores shared with layout runs, synthesis and other test builds at a load average of 15 to 60. It took 1 h 15 min 32 s of wall-clock
time and 16,115 s of processor time (15,401 s user, 714 s system), and build/ held 3.6 GB at the most. Every
step passed but formal, in which sched_tiles and regs_cover ran past the 2,400 s limit with a small share
of a core. Both passed when run again on the same commit at a load average of about 5, sched_tiles in
725 s and regs_cover in 714 s (make formal PROOF="sched_tiles regs_cover" FORMAL_JOBS=2). mutants-ci
killed all 46 rows.

=============  ======  =========
step           result  wall, s
=============  ======  =========
test           pass    2880
test-team-sim  pass    228
coverage       pass    1131
mutants        pass    293
lint           pass    530
elab           pass    78
formal         fail    2402
=============  ======  =========

A second clean run was started on commit 297aca3, which holds the pair's lint builds, on an otherwise
quiet machine at a load average of 10 to 13. Its test step passed all 215 tests in 29 minutes, and lint
(244 s), elab (38 s) and formal (all 19 runs, 1,395 s) passed. The team-simulator, coverage and mutant
steps had not ended when this release was landed, so that run has no total.

Building the unit testbenches once with coverage counters for both the test and coverage steps was
measured on tb_cost, where the counters added 23 to 28 % to the processor time of each test. Section 8.5
weighs it against the build and test times of section 8.6. No run of this release was made restricted to
two cores.

8.2.5 Random initial state
..........................

Every Verilator run starts the design and the testbench from random values, and the second simulator starts
every module under rtl/ from random values. Both draw them from the seed of the test's list line unless
INIT_SEED gives another, and the stimulus keeps the list's seed either way. Verilator takes one seed for both
the initial values and $urandom, so the runner constructs the model from INIT_SEED and restores the test's
seed before the first evaluation (tools/README.rst).

The top-level tests of CI, every node-plane test and every engine test were run at four initial-state seeds
on 2026-12-22, on commit 5c29ea0, which holds the RTL, testbenches and lists of ae92229 with the INIT_SEED
option and the selection dv/tests/init_state.select. Each seed n was run as follows::

    make test SELECT=dv/tests/init_state.select INIT_SEED=<n> JOBS=3 TEST_TIMEOUT=1200 \
      BUILD_DIR=build/init<n> OBJECT_CACHE=build/ccache

The selection holds 110 tests in five builds: the 41 top-level tests of dv/tests/ci.select, the 32 tests of
dv/tests/nodeplane.list and the 37 of dv/tests/engine.list (25 at ChainHops 2, 11 at 1 and one at 16). The
results are listed below. The wall-clock time includes the model's own checks, and the machine was shared
with other work at a load average of 11 to 14. The builds of seeds 1003 and 1004 took most of their objects
from the object cache.

=====  ==============  ==============  ==============  ===========  ======  ======
seed   top (41)        nodeplane (32)  engine (37)     wall         builds  tests
                                                                    CPU, s  CPU, s
=====  ==============  ==============  ==============  ===========  ======  ======
1001   passed          passed          passed          17 min 45 s  1,204   1,201
1002   passed          passed          passed          21 min 20 s  1,244   1,175
1003   passed          passed          passed          9 min 3 s      141   1,191
1004   passed          passed          passed          9 min 41 s     152   1,242
=====  ==============  ==============  ==============  ===========  ======  ======

All 440 runs passed. The logs were compared to confirm that the stimulus stays on the list's seed.
top_random_all printed the same jobs, buffers and cycle numbers at all four seeds as a run of the same
executable without INIT_SEED, and 98 of the 110 tests printed the same log at every seed. engine_tile_ov0
started its second and third tiles 29 and 32 cycles later at seed 1001 than at the other three, and eleven
export tests of the node-plane suite had other zigzag period ranges and gaps between tiles at seed 1003.
Every check of those runs passed.

The differences came from the testbenches. The node-plane and engine testbenches set their clock to zero in
an initial block, so a random start of one gave a falling edge at time 0. The processes clocked on the
falling edge (the export ready and, in the engine testbench, the write port's ready) then drew one more
value before reset, and every later draw of the stimulus moved by one. In the second simulator, which
starts only the modules under rtl/ from random values, nodeplane_export_t8_l64 printed the same log at
INIT_SEED 1001 and 1003 as without INIT_SEED. Both testbenches now take the clock's start value in its
declaration, which gives no edge. After that change the eleven export tests and engine_tile_ov0 printed the
same log at seeds 1001 to 1004 as without INIT_SEED, with make test SELECT=<the eleven tests> INIT_SEED=<n>
and make test TEST=engine_tile_ov0 INIT_SEED=<n>. The other unit testbenches still set their clock in an
initial block and were not run at these seeds.

The other 33 top-level tests, among them top_util_hier_l16_t32, the other unit suites, the coverage builds
and the second simulator were not run at these seeds.

8.2.6 One build per testbench
.............................

From commit 2cb2b68 on, the test step builds every testbench once, with coverage counters, and runs the
tests of the coverage selections beside its own, and the coverage step only reports on that data (section
8.2). Mutant copies are built the same way, so that they still take their objects from the object cache,
and their tests stop at the first mismatch (section 6.2). The random edge-group tests draw frames of 100 to
140 columns at K = 2 (section 4.6).

.ci/run was run on 2026-12-22 from a clean clone of 2cb2b68, as taskset -c 0,1 env HOME=<empty folder>
CI=true /usr/bin/time -v bash .ci/run, on two cores of the eight-core machine while other work kept its load
average at 11 to 13. nproc gave 2, so every step ran with two jobs, one step after the other, and the run got
150 % of the two cores. Every step passed. The processor time of each step is the user and system time of
its processes, which .ci/run now prints, and that of the whole run is the figure of /usr/bin/time. The
figures of d1ff111 are those of section 8.2.3, on a quiet machine, where the processor time of the single
steps was not recorded.

=============  ===============  ===============  ===============  ====================
step           d1ff111, wall,   2cb2b68, wall,   2cb2b68, CPU, s  this tree, CPU, s
               s                s
=============  ===============  ===============  ===============  ====================
lint           68               60               59               59 (2cb2b68)
elab           2                2                3                3 (2cb2b68)
test           1,144            2,028            3,057            2,456 (measured)
test-team-sim  75               73               115              115 (2cb2b68)
coverage       770              4                3                3 (measured)
mutants        684              954              1,263            1,263 (2cb2b68)
formal         738              639              1,165            1,165 (2cb2b68)
whole run      3,481            3,760            5,670            5,064
=============  ===============  ===============  ===============  ====================

The run of 2cb2b68 took 1 h 2 min 40 s and 5,670 s of processor time (5,321 s user, 349 s system),
against 6,825 s for d1ff111. Its test step ran 192 tests in fourteen builds, with 1,463 s for the builds
(tb_top 582 s, tb_engine 288 s, tb_nodeplane 199 s, the other eleven 394 s) and 1,587 s for the tests. The
mutant step killed all 55 rows, with 1,127 s for the builds of the copies and 113 s for their tests, and
the 23 proofs took 1,149 s of process time between them, the longest sched_tiles (255 s, 307 s of
wall-clock time) and regs_cover (237 s, 291 s). The coverage report gave 99.8 % of lines and 99.7 % of
branches, every unit at 98.5 % or more, and 130 of 131 cover points hit with 1 waived.

The tree of this section then took the 23 tests below out of CI, which took 773 s in that run. They run in
make regress. This tree's test and coverage steps were then run from a clean clone of 93a01e4 (make test
JOBS=2 PRUNE=1 TEST_TIMEOUT=1200, then make coverage, under taskset -c 0,1 with /usr/bin/time, at a load
average of 5 to 7): all 169 tests passed in 1,412 s of wall-clock time and 2,456 s of processor time (builds
1,562 s, tests 886 s), and the coverage report passed with the figures above. The other steps in the last
column are those of 2cb2b68, whose steps this tree does not change, and the whole of .ci/run was not run on
this tree. Its coverage was checked by merging only the data that the run left for the 169 tests that remain
(dv/coverage/report.py on that merge): the report is the same as above in every unit and file, and every
cover point is still hit. Each feature but the edge tiles that end in each lane group keeps a CI test, named
in the table.

============================  =======  ===================================================================
test                          CPU, s   kept in CI by
============================  =======  ===================================================================
top_random_edge_groups        197.7    none at the top level, the other tests reach its points, and the
                                       four edge-group tests run in make regress (section 4.6)
top_tile_edge_groups          102.5    as top_random_edge_groups
top_reject                    62.4     regs_reject (coverage selection), top_regs
top_queue                     53.1     top_poll_queued, top_read_error and the other tests with a job
                                       queued
top_queue_full                21.2     regs_queue (coverage selection), top_poll_queued
top_five_jobs                 17.3     regs_queue (coverage selection), top_poll_queued
top_flush_points              41.4     top_abort, top_held_abort, top_held_command_abort
top_request_mux               35.7     top_tile_128x32, top_write_pressure_block
top_hier_k2                   41.2     top_half_res_hier, top_random_all, top_util_hier
top_seeds_read                29.7     top_half_res_hier, top_util_hier (seeded hierarchical jobs)
top_half_res_luts             24.5     top_half_res_hier (random LUTs)
engine_t8_l64 and 11 more     146.0    top_block_t4_l128, top_block_t32_l16, top_block_flat,
engine tests                           top_block_max_cost, top_tile_edge and the engine tests that stay
============================  =======  ===================================================================

The engine tests that left are engine_t8_l64, engine_t4_l128, engine_t32_l16, engine_flat,
engine_tile_ov4, engine_tile_ov0, engine_tile_edges, engine_export_flush, engine_costbound_l128_t4_r21,
engine_heights_ns, engine_seeded_hier and engine_max_cost_l2. engine_edge, engine_t4_l16,
engine_max_cost_l3 and engine_max_cost_l4_half stay, so the engine testbench is still built and its objects
reach the object cache for the mutants of the store core.

The rows of np_array (section 6.2) are not yet in CI. Its 13 killed rows were run one at a time after the
run above, in the same clone and so with its object cache, with make mutants MUTANT=<id> under taskset -c 0,1
and /usr/bin/time, and every one was killed again. Their processor time is listed below. Rows 85 to 87 and
89 are killed by the cycle watchdog of nodeplane_export_watchdog_t4_l16 (150,000 cycles), the others at
their first mismatch or failed assertion.

=====  ================================  ===========  =========  ===============
row    test                              build, CPU   test, CPU  whole row, CPU,
                                         s            s          s
=====  ================================  ===========  =========  ===============
76     nodeplane_export_t8_l64           31           0.1        31
77     nodeplane_export_t8_l64           32           1.8        35
78     nodeplane_export_t8_l64           51           0.1        52
79     nodeplane_export_t8_l64           203          0.1        204
80     nodeplane_export_t8_l64           39           0.1        39
83     engine_t32_l16_hops16             257          0.2        258
84     engine_edge                       34           0.4        35
85     nodeplane_export_watchdog_t4_l16  23           6.8        30
86     nodeplane_export_watchdog_t4_l16  21           6.8        28
87     nodeplane_export_watchdog_t4_l16  19           7.0        27
88     nodeplane_idle_hold_t8_l32        21           0.2        22
89     nodeplane_export_watchdog_t4_l16  23           7.9        31
90     nodeplane_export_t8_l64           21           7.4        29
total                                                            819
=====  ================================  ===========  =========  ===============

The 13 rows add about 820 s to the mutant step, which would bring the estimate above to about 5,880 s. Two
rows take more than half of it. Row 83 is killed only at 16 chain hops, by a test of a testbench build that
no other CI step makes, so its copy compiles the whole engine testbench. The copy of row 79 compiled most
of the node-plane testbench again, for a reason that was not looked into.

On the machine of section 8.2 that runs CI 1.6 to 2 times slower, d1ff111 took 12,279 s of processor time
for 6,825 s here, 1.8 times as much, in 1 h 47 min 33 s. At that ratio the estimate above comes to about
9,100 s there, about 80 minutes on two cores at the same share of processor time per wall-clock second.
That is inside 90 minutes, though with a margin of about 10 minutes only, and far above the specification's
aim of about half an hour. With the rows of np_array the estimate comes to about 10,600 s there, or about
93 minutes, so that unit needs a further saving elsewhere before it joins.

8.2.7 Runs of the release tree
..............................

The runs below were made on 2026-12-22 on the release tree and the tree just before it. 755a7e4 holds
every change of the release but the seed writer's registered window bounds (design review case C3), and
a10675d adds them. The two trees differ in rtl/dgv_np_seed.sv and its checker only. Later commits change
documents alone.

.ci/run ran from a clean clone of 755a7e4 as taskset -c 0,1 env HOME=<empty folder> /usr/bin/time -v bash
.ci/run. nproc gave 2. The machine was not quiet: the other six cores ran synthesis, layout, store tests and
the 1280x800 job for the whole of the run, at a load average of 5 to 8, so the figures are an upper bound
for a quiet machine. Every step passed, and the run took 56 min 14 s of wall-clock time and 6,498 s of
processor time (6,008 s user and 490 s system). The mutants step ran the 79 killed rows of all ten units,
np_array and the rows of the north border copy and the read DMA's head registers among them, and each was
killed again. The steps took the times below, in seconds, as the summary of .ci/run gives them.

=============  ======  ======
step           wall    CPU
=============  ======  ======
lint           67      68
elab           3       3
test           1,291   2,551
test-team-sim  60      115
coverage       2       3
mutants        1,128   2,234
formal         822     1,524
=============  ======  ======

The test step ran 169 tests and the second simulator 16, and all passed. Coverage was 99.8 % of lines and
99.7 % of branches over every file of rtl/dgv_top.f, every unit at 99.4 % of lines and 98.5 % of branches or
more, and 131 of 132 cover points were hit and one is waived. top_util_hier gave 87.94 % in 403,462
cycles. The 23 proof runs passed with the limit of 1,800 s each, the longest in 295 s (sched_tiles). At the ratio of 1.8
between the slower machine of section 8.2 and this one, the run would take about 11,700 s of processor time
there, or about 100 minutes on two cores. That is inside the limit of 120 minutes but above the aim of 90
minutes and far above the specification's aim of about half an hour (doc/known_issues.rst).

.ci/run also ran on all eight cores from a clean clone of 4264140, which holds the release RTL, with an empty
HOME and nothing else running but the 1280x800 job on one core. nproc gave 8, so the proofs took two cores
beside the tests from the start. Every step passed in 18 min 51 s of wall-clock time and 6,681 s of
processor time (6,138 s user and 543 s system). The test step took 638 s (2,603 s of processor time), the
second simulator 31 s, the mutants 461 s (3,907 s) and the formal step, beside them, 912 s.

make regress ran on a clean checkout of a10675d as taskset -c 4-7 make regress JOBS=4, with its default
limit of 300 s a test, while the two-core CI run and the 1280x800 job used other cores. It ran 253 tests in
17 builds, and all passed, the longest in 172 s (top_random_edge_groups_2). It took 24 min 29 s of wall-clock
time and 5,641 s of processor time, 2,257 s of it in builds that found no object cache.

make framerate-team-sim ran on a checkout of a10675d under taskset -c 3. The 1280x800 job passed with its
maps bit-exact to the model in 12,458,604 cycles, 32.11 frames/s at 400 MHz and 89.00 % utilization, in
37 min 46 s of wall-clock time and 2,245 s of processor time, with 1.5 GB of memory. A run on 7201693,
before the seed writer's registered bounds, gave the same cycle count in 37 min 27 s.

8.2.8 Accuracy runs
...................

The accuracy checks of section 5 were run on the RTL of the release tree (a10675d) with the testbench and
model of this tree, on the shared machine at a load average of 9 to 15. top_accuracy_block and
top_accuracy_hier ran on one tb_top build (634.7 s of processor time), and top_accuracy_hier_textured on a
build of the final testbench and model (537.7 s), on which top_accuracy_block passed again in 45.7 s. Every
map matched the model in every pixel. The processor time is that of the simulator or of the program alone.

==========================================  ==================================================  ======
run                                         result                                              CPU, s
==========================================  ==================================================  ======
make test TEST=top_accuracy_block           passed, 30,230 of 30,265 pixels within one          41.3
                                            disparity (99.88 %), 35 missed
make test TEST=top_accuracy_hier            passed, 29,617 of 29,637 (99.93 %), 20 missed       126.0
make test TEST=top_accuracy_hier_textured   passed, 7,053 of 7,101 (99.32 %), 48 missed         46.1
make -C dv/model check, accuracy program    passed, 12 jobs, 99.68 to 99.85 %, no pixel more    24.3
                                            than one disparity from double precision
make -C dv/model accuracy                   passed, 24 jobs, 99.66 to 99.91 %, no pixel more    44.7
                                            than one disparity from double precision, at most
                                            0.0623 disparity apart
==========================================  ==================================================  ======

The two top-level tests that joined the test step add about 90 s of processor time to CI, and the
accuracy program adds about 24 s to the model's checks, which run once before the test step.

In a local copy that was not committed, with AccuracyTargetPerMille at 999 make test
TEST=top_accuracy_block failed with "accuracy 99.8 % below the target of 99.9 %", and make -C dv/model
check failed with ACCURACY_TARGET_PER_MILLE at 999 (six of its twelve jobs below the target) and again
with SPLIT_LIMIT_PER_MILLE at −1, below the measured figure of 0 (the six fixed-versus-double checks).
The limits were then restored to 950 and 10 and both checks passed as above.

8.2.9 Runs of the tree with the flush mask and the reset registers
...................................................................

.ci/run ran on 2026-12-23 from clean clones with an empty HOME, as the table below gives. The two-core run
was made on ea08cc9 under taskset -c 0,1 while make regress and then the six-core run used the other six
cores, so its time is an upper bound. Its coverage step failed, because the units ran from their power-up
state in the first edges of every top-level test and hit six state defaults whose exclusions say they cannot
be reached. eda6719 restarts the coverage counts when the testbench's assertions start (section 3), and the
six-core run on it passed every step, the coverage step with 99.8 % of lines and 99.7 % of branches, every
unit at 99.4 % and 98.5 % or more, and 131 of 132 cover points hit with one waived. top_util_hier gave
87.94 % in 403,462 cycles in both runs.

=================================  =======  ==========================  ===========  ========
run                                RTL      result                      wall         CPU, s
=================================  =======  ==========================  ===========  ========
.ci/run under taskset -c 0,1       ea08cc9  every step passed but       62 min 20 s  7,162
                                            coverage (see above)
.ci/run under taskset -c 2-7       eda6719  passed                      25 min 57 s  6,742
make regress JOBS=6 under          ea08cc9  266 of 266 passed           23 min 41 s  7,803
taskset -c 2-7
=================================  =======  ==========================  ===========  ========

The steps of the two-core run took the following wall-clock and processor times, in seconds: lint 80 and 81,
elab 4 and 3, test 1,608 and 3,149 (173 tests), the second simulator 113 and 203 (16 tests), coverage 5 and
4, mutants 1,150 and 2,278 (79 rows) and formal 775 and 1,440 (23 runs). make regress ran at the default
limit of 300 s a test, with builds through the object cache of the trees of this session, and its processor
time is that of the builds (3,133 s) and the tests (4,670 s). The processor time of the six-core run counts
the steps in the foreground (test, second simulator, coverage and mutants), because lint, elab and formal
run beside them there.

After these runs the store checker's rule that no done comes during a flush (a_flush_no_done) was put in the
time base of the lagged core signals, like the other rules on the tile port (fd91449). On that tree the
node-plane list with top_reset_export, top_reset_export_hops16, top_reset_zigzag and
top_abort_block_release (36 tests, make test SELECT=<file> JOBS=8) and make lint passed. CI was not run again
on it.

8.2.10 Runs of the tree with the shortened tile-count path
...........................................................

.ci/run and make regress ran on 2026-12-23 from clean clones with an empty HOME, as the table below gives.
f59e68d holds the RTL of the changes of section 8.7 and 2cd63cf adds only documents. The first two-core run
shared the machine with make regress on four other cores and, for its first 30 minutes, with tests of another
tree on its own two cores. It had passed every step but formal after 110 minutes, and was stopped so that the
second run had the machine to itself. The second run passed every step, the coverage step with 99.8 % of
lines and 99.7 % of branches, every unit at 99.4 % and 98.5 % or more, and 131 of 132 cover points hit with
one waived. top_util_hier gave 87.94 % in 403,462 cycles in both.

=================================  =======  ==========================  ============  ========
run                                commit   result                      wall          CPU, s
=================================  =======  ==========================  ============  ========
.ci/run under taskset -c 0,1       f59e68d  every step passed but       stopped at    not
                                            formal, which was stopped   110 min       recorded
.ci/run under taskset -c 2,3       2cd63cf  passed                      104 min 57 s  12,172
make regress JOBS=4                f59e68d  266 of 266 passed           57 min 22 s   13,417
TEST_TIMEOUT=1200 under
taskset -c 4-7
=================================  =======  ==========================  ============  ========

The steps of the second two-core run took the following wall-clock and processor times, in seconds: lint 98
and 99, elab 5 and 5, test 2,601 and 5,128 (173 tests), the second simulator 199 and 346 (16 tests),
coverage 6 and 6, mutants 2,025 and 4,021 (79 rows) and formal 1,363 and 2,567 (23 runs). Against the
two-core run of section 8.2.9 every step took about 1.7 times the processor time, the formal step among
them, whose proofs changed only by the scheduler's drain register, so the machine was slower on the day by
about that factor. make regress ran with the limit of CI, 1,200 s a test, because it shared the machine with
the first CI run, and its processor time is that of the builds (5,378 s) and the tests (8,039 s).

8.3 Mutant builds
-----------------

Each mutant row verilates and compiles its unit testbench in a fresh copy of the tree. With the object
cache of section 8, the copy takes every object that its fault does not change from the builds of the test
step. make mutants-ci MUTANT_JOBS=2 was timed with /usr/bin/time under taskset -c 6,7 on the shared machine,
after a make test build of the eight unit testbenches that the rows of dv/mutants/ci_units.list use had
filled the cache, as the test step does in CI. The run before the change was made with CCACHE_DISABLE=1, which compiles exactly
as the runner did without the cache. The load of the machine fell during the second run, so the processor
time is the figure to compare.

==========  ========  ==========  ======  ============  =============================
run         wall      CPU, s      rows    load average  compiles taken from the cache
==========  ========  ==========  ======  ============  =============================
before      44:25     2,460       37      17 to 19      none
after       7:45      644         37      4 to 10       1,025 of 1,201
==========  ========  ==========  ======  ============  =============================

Every row was killed in both runs. After the change the row builds took 584 s of processor time between
them. A row still compiles much when its fault changes the root header, which every file includes through
the precompiled header (row 3 of dgv_regs, 49 s), or lies in a module that Verilator keeps as a class of its
own and splits over many files, all of which change (rows 51 and 52 of dgv_pe, 40 s each).

In the two-core run of section 8.2 the step took 1,283 s, and the same share of its processor time gives
about 340 s. With the shortened tests of section 8.4 a two-core run is expected to take about 85 minutes.
That figure is an estimate, because the whole of .ci/run was not run again.

8.4 Shortened top-level tests
-----------------------------

Seven of the slowest top-level tests were shortened for CI, five in this section's step and two more in that
of section 8.8, which also cut top_random_post and top_slow_export_responses further. Each keeps its frame,
its levels and its memory settings, and still compares every pixel and every boundary record with the
model. The random tests run the first jobs of the same random sequence, so their jobs are a subset of the
longer runs. The tests whose figures the README quotes (top_util_hier, top_util_hier_l16_t32 and
top_accuracy_hier) were left at their frames. The table below gives each test's length in dv/tests/top.list,
its length before it was shortened and the sections that shortened it. make regress also runs every one of
them at that earlier length (section 8.9).

=========================  ===================================  =================  ============
test                       length in top.list                   before shortening  shortened in
=========================  ===================================  =================  ============
top_random_block           4 jobs, its first queued group       8 jobs             8.4
top_random_post            5 jobs                               8 jobs             8.4, 8.8
top_random_all             3 jobs, its first queued group (a    6 jobs             8.4
                           hierarchical job, a block-based job
                           on its scratch area and a second
                           hierarchical job)
top_hier_k2_three_levels   T = 4, with three levels, K = 2      T = 8              8.4
                           and OV = 2
top_slow_export_responses  T = 4, K = 2, with two levels and    T = 8, K = 3       8.4, 8.8
                           scratch write responses after 3000
                           cycles
top_tile_t32_l16           K = 2                                K = 3              8.8
top_behind_tile            K = 2 for its first tile-based job   K = 3              8.8
=========================  ===================================  =================  ============

The four tests of this section's first cut were measured before and after it. top_random_post went from
eight jobs to six and K stayed at 3 in top_slow_export_responses, and section 8.8 gives the later cuts. The
old and new lines were run together by tools/run_tests.py --jobs 2 on the tb_top build of make test
SUITE=top, on the shared machine at a load of about 19. The simulated cycles and the processor time of the
simulator are the figures to compare. All eight runs passed.

=========================  ================  ================  ================  ================
test                       cycles, before    cycles, after     CPU, s, before    CPU, s, after
=========================  ================  ================  ================  ================
top_random_block           506,827           175,705           191.1             55.4
top_random_post            440,398           373,182           161.0             127.6
top_hier_k2_three_levels   364,257           217,332           129.9             70.1
top_slow_export_responses  529,131           434,613           178.8             138.9
total                                                          660.8             391.9
=========================  ================  ================  ================  ================

top_slow_export_responses gains least, because most of its cycles wait for the slow scratch write responses.
The figures of section 8.1 were measured with the longer tests.

top_random_all was shortened later, and its second queued group of three hierarchical jobs was dropped. Its
last job now ends at cycle 184,620 instead of 439,068, with the same first three jobs. It passed in 86.3 s of
processor time in make test SUITE=top TEST=top_random_all JOBS=3, against 231.4 s in the test step of
section 8.6. The load average fell from 17 to 8 during that run, so part of the difference is the lighter
load.

8.5 Coverage step
-----------------

The coverage step now builds and runs nothing. It merges and checks the data of the test step's builds,
which carry the counters (section 8.2), and section 8.2.6 gives the processor time of that change. The rest
of this section describes the coverage step as it was before, with builds of its own.

The coverage step builds its thirteen testbenches again with coverage counters. Its generated C++ and the
run-time library (built with VM_COVERAGE=1) differ from those of the test step in every file, so none of its
compiles hit the object cache. A coverage build of tb_sched after the test step's builds had filled the cache
made 31 compiles and 31 misses. The selection names each of its 41 tests once (35 from the unit lists and the
six of dv/coverage/top.select), and each testbench is built once. Every test of the selection also runs in
the test step, but there without coverage counters, so those runs cannot stand in for it.

The unit testbenches are compiled without optimization, which suits their short tests. The top-level
testbench is compiled at -O1, because at -O0 its four tests ran about ten times longer than in the test
step's -O2 build, far more than the build saves. The figures are listed below, in seconds of processor time,
measured as described in section 8.6.

==================  ==================  ==================  ==================
build or test       test step, -O2      coverage, -O0       coverage, -O1
==================  ==================  ==================  ==================
tb_top build        1,110.2             631.0               788.9
top_regs            4.6                 33.6                7.8
top_tile_128x32     6.4                 77.9                12.8
top_flush_points    60.9                612.0               107.7
top_request_mux     47.9                576.2               96.1
total                                   1,930.7             1,013.3
==================  ==================  ==================  ==================

The -O1 build took 158 s more than the -O0 build and its four tests 1,075 s less, so the step saves
917 s. The -O1 figures are from a second make coverage JOBS=3 PRUNE=1 run on the same day, at a load average
of 12 to 24, whose unit builds came from the object cache of the first. Both reports gave the same figures
for every unit and file: 99.8 % of lines and 99.6 % of branches overall, and 130 of 131 cover points hit
with 1 waived. top_held_command_abort and top_held_command_error joined the selection after these runs.
They take 7.1 s and 6.5 s in the test step's build (make test SUITE=top). make coverage with SELECT naming
these two tests alone passed both in the coverage build, in 11.7 s and 11.4 s after a build of 912 s. Its
report failed, because two tests reach too little of the design for the minimums. The whole step has not
been run with them.

The unit testbenches still have a build of their own for each step. A single build with counters and the
test step's optimization, used by both steps, would remove the second build, and the coverage step would
take every compile of it from the object cache. For the unit testbenches other than the node plane, the
coverage builds took 940 s and their 32 coverage tests 548 s at -O0. Against that, the counters would slow
the 570 s of their test-step runs by about a quarter (23 to 28 % on tb_cost), and the coverage step would
still verilate and link each testbench. The saving is estimated at 800 to 1,000 s, but the change was not
measured and is not made. The node plane would lose by it, because its test-step runs take 629 s.

8.6 Processor time of the test and coverage steps
-------------------------------------------------

The test and coverage steps were measured on 2026-12-21 from an empty build folder, with the processor time
(user and system, children included) that tools/run_tests.py prints for every build and every test and sums
under its summary. make test JOBS=3 PRUNE=1 ran without the object cache, which was not installed on the
machine at the time, and make coverage JOBS=3 PRUNE=1 compiled through an empty cache. The machine was shared
with other work, at a one-minute load average of 14 to 22 on eight cores for the test step (after its first
ten minutes, in which it rose from 4) and 11 to 24 for the coverage step, so every figure is higher than on an
idle machine. The top-level build took 1,110 s here against 843 s in the clean run of section 8.2, and the
engine build 637 s against 455 s. Every test passed, and the coverage report passed with the figures of
section 6.1.3.

The figures of the tree as it was, before the top-level coverage build moved to -O1, are listed below in
seconds of processor time.

============  ==========  =====  ==========  ==========  =====  ==========
testbench     test        tests  test runs   coverage    tests  coverage
              build                          build              runs
============  ==========  =====  ==========  ==========  =====  ==========
tb_top        1,110.2     67     3,710.7     631.0       4      1,299.7
tb_engine     636.8       17     346.0       347.9       3      162.3
tb_nodeplane  351.0       28     628.5       192.7       3      129.7
tb_pe         297.6       9      13.1        124.1       1      18.9
tb_cost       141.8       27     88.6        73.6        4      55.5
tb_select     114.2       6      99.2        76.2        2      267.1
tb_post       104.4       20     3.2         68.3        7      7.6
tb_regs       102.8       8      4.6         49.7        4      5.7
tb_boundary   94.3        13     9.1         49.4        5      20.7
tb_sched      91.0        10     0.5         49.3        3      0.8
tb_rdma       88.1        3      2.2         50.0        1      4.5
tb_wdma       78.0        4      3.8         46.0        1      4.3
tb_model      33.1        1      0.4
tb_ram        29.6        2      0.6         5.7         1      1.0
total         3,272.9     215    4,910.5     1,763.9     39     1,977.8
============  ==========  =====  ==========  ==========  =====  ==========

The whole test step took 1 h 27 min 18 s of wall-clock time and 8,199 s of processor time (8,015 s user,
184 s system), and the coverage step 42 min 35 s and 3,749 s (3,540 s user, 209 s system). The
longest test-step runs were the measurements top_util_hier (283 s), top_util_hier_l16_t32 (266 s) and
top_accuracy_hier (237 s), then top_random_all (231 s), top_random_post (221 s), top_slow_export_responses
(210 s) and top_behind_tile (166 s). The six target measurements took 1,015 s between them.

With the top-level coverage build at -O1, the coverage step of a clean run is estimated at 2,830 s (builds
1,922 s, tests 903 s), from the figures above with the -O1 build and tests of section 8.5 in place of the
-O0 ones. The shorter top_random_all of section 8.4 takes about 145 s off the test step. Under this load the
runs take more processor time than on a quieter machine: top_random_post took 220.7 s here against 127.6 s
in section 8.4.

The other steps were not run in this measurement. With the figures of earlier runs for the proofs (about
1,300 s, section 7.1), the mutants (about 800 s, scaled from 644 s for 37 rows in section 8.3) and lint and
synthesis lint (about 300 s on one core), and without the second simulator's tests, whose processor time
was not measured, a clean run of this tree is estimated at about 13,300 s at this load. That is well above
8,000 s, and the test step alone takes about as much. Getting below it also needs shorter top-level tests
besides the target measurements, the shared unit builds of section 8.5, or both. The whole of .ci/run was not
run.

8.7 Sign-off runs
-----------------

The sign-off runs of this release are listed below. They were made on 2026-12-21 on the shared eight-core
machine at a load average of 14 to 24, one at a time beside the 1280x800 job of make framerate-team-sim,
which took one core throughout. Synthesis ran on two threads (SYNTH_THREADS=2) and the layout on two cores
(NUM_CORES=2). The processor time is user and system time, and the memory is the largest resident set of
the run.

======================================  ============================  ============  =======  ==========
run                                     result                        wall          CPU, s   memory, GB
======================================  ============================  ============  =======  ==========
make synth                              met, +7 ps before buffering   13 min 17 s   901      8.9
                                        and +8 ps in the layout
                                        estimate
make gate-sim                           passed, 64x32 block job       3 min 5 s     154      3.8
                                        bit-exact in 5,473 cycles
make gate-reset                         passed                        1 min 2 s     57       3.9
make pnr UNIT=dgv_engine_ctrl_flat      met at WC and BC, no DRC      3 min 6 s     121      0.4
                                        violation, no unrouted net
make equiv UNIT=dgv_engine_ctrl_flat    passed                        7 s           5        0.1
make framerate-team-sim                 passed, 12,458,604 cycles,    1 h 21 min    4,660    1.6
                                        32.11 frames/s at 400 MHz,
                                        maps bit-exact
======================================  ============================  ============  =======  ==========

The runs above were made on the RTL before the lane group's shared exit bus, its index port and the
store's shared stage and delay modules. The runs below were made on 2026-12-22 on the eight-core machine,
the synthesis runs on three threads. c8420f2 is the final RTL of this release, and 9507001 the tree before
the lane groups' registered reset and the core's port paths. The register block's layout ran on the RTL of
its new descriptor check, which c8420f2 holds unchanged, and the proof of mutant row 75 was run again on
the final RTL because the group's beat stages changed after it was written.

======================================  =======  ============================  ============  =======  ==========
run                                     RTL      result                        wall          CPU, s   memory, GB
======================================  =======  ============================  ============  =======  ==========
make synth                              9507001  missed, −130 ps before        11 min 27 s   518      12.5
                                                 buffering (read DMA), +39 ps
                                                 in the layout estimate
make synth                              c8420f2  met, +8.9 ps before           3 min 31 s    483      12.0
                                                 buffering, +29 ps in the
                                                 layout estimate
make gate-sim                           c8420f2  passed, 64x32 block job       1 min 10 s    105      3.8
                                                 bit-exact in 5,473 cycles
make gate-reset                         c8420f2  passed                        9 s           25       3.6
make pnr UNIT=dgv_regs_flat             c8420f2  met, +735 ps setup at WC,     about 3 min
                                                 +24 ps hold at BC
make equiv UNIT=dgv_regs_flat           c8420f2  passed
make prove MUTANT=75                    c8420f2  equivalent, both setups
                                                 proved by k-induction
======================================  =======  ============================  ============  =======  ==========

The processor time and memory of the last three runs were not recorded. make framerate-team-sim was run
again on the release RTL, as section 8.2.7 gives.

The memory of the 1280x800 job was read from the process list while it ran. make gate-sim and make
gate-reset read the netlist of make synth, so a change of the RTL needs all three, about 18 minutes in all
at this load.

The layout runs of the store unit below were made on 2026-12-22 on four of the eight cores of the shared
machine (NUM_CORES=2), two runs at most at a time, at a load average of about 25 except for the runs on
78f869b, which ran at a load average of about 5. Each make pnr run
includes the synthesis of its unit. The RTL is named by its commit on the store branch: a4f8674 is this
release's RTL, 03489b4 registers the reset at the edge of each lane group, and 78f869b also keeps the
core's port inputs off its long paths and rebuilds the group's beat stages, which synthesis maps to the
same netlist. The PE is the same on all three, and the lane group on the first two. The first three runs of the store unit time its ports against one latency of 600 ps,
and the others against the clock at a register of its core (syn/dgv_top.sdc).

==========================================  =======  ==============================  ===========  =======  ==========
run                                         RTL      result                          wall         CPU, s   memory, GB
==========================================  =======  ==============================  ===========  =======  ==========
make pnr UNIT=dgv_pe                        a4f8674  met, +635 ps setup at WC,       1 min 16 s   89       0.4
                                                     +21 ps hold at BC
make pnr-abstract TOP=dgv_pe                a4f8674  written                         9 s          9        0.2
make pnr UNIT=dgv_np_group                  a4f8674  met, +491 ps setup at WC,       7 min 30 s   355      2.2
                                                     +22 ps hold at BC
make equiv UNIT=dgv_np_group                a4f8674  passed                          1 min 10 s   46       0.5
make pnr UNIT=dgv_np_array_flat             a4f8674  missed, −22 ps setup at WC,     14 min 33 s  599      3.4
                                                     +12 ps hold at BC
make pnr UNIT=dgv_np_array_flat             a4f8674  met, +108 ps setup at WC,       13 min 32 s  570      3.4
                                                     +34 ps hold at BC
make pnr UNIT=dgv_np_array16_flat           a4f8674  met, +290 ps setup at WC,       7 min 0 s    311      2.0
                                                     +41 ps hold at BC
make pnr UNIT=dgv_np_group                  03489b4  met, as on a4f8674              8 min 47 s   351      2.2
make pnr-abstract TOP=dgv_np_group          03489b4  written                         26 s         22       0.9
make equiv UNIT=dgv_np_group                03489b4  passed                          1 min 8 s    46       0.5
make pnr UNIT=dgv_np_array16_flat           03489b4  met, +445 ps setup at WC,       8 min 42 s   298      2.0
                                                     +37 ps hold at BC
make equiv UNIT=dgv_np_array16_flat         03489b4  passed                          1 min 28 s   51       0.4
make pnr UNIT=dgv_np_array_flat             03489b4  met, +278 ps setup at WC,       14 min 58 s  598      3.3
                                                     +33 ps hold at BC
make equiv UNIT=dgv_np_array_flat           03489b4  passed                          2 min 24 s   87       0.6
make pnr UNIT=dgv_np_group                  78f869b  met, as on a4f8674              3 min 24 s   313      2.2
make pnr-abstract TOP=dgv_np_group          78f869b  written                         19 s         22       0.9
make equiv UNIT=dgv_np_group                78f869b  passed                          32 s         40       0.5
make pnr UNIT=dgv_np_array16_flat           78f869b  met, +419 ps setup at WC,       3 min 18 s   274      2.0
                                                     +33 ps hold at BC
make equiv UNIT=dgv_np_array16_flat         78f869b  passed                          39 s         51       0.5
make pnr UNIT=dgv_np_array_flat             78f869b  met, +303 ps setup at WC,       5 min 54 s   540      3.3
                                                     +21 ps hold at BC
make equiv UNIT=dgv_np_array_flat           78f869b  passed                          1 min 6 s    79       0.6
==========================================  =======  ==============================  ===========  =======  ==========

Every layout above routes with no DRC violation and no unrouted net. The miss of the first run at 64 rows
runs from the input desc[1021] to the sequencer's ring_base[5] through about 25 hold buffers, which the
single port latency called for at WC. The time of each stage of the runs on 78f869b and of the PE, wall and
processor time, is given below. Synthesis took 1 to 10 s of each run, and the flow's own steps between
the stages take the rest.

===========================  ==============  ==============  ====================  ==================
stage                        dgv_pe          dgv_np_group    dgv_np_array16_flat   dgv_np_array_flat
===========================  ==============  ==============  ====================  ==================
floorplan and supply grid    2 s, 2 s        5 s, 6 s        5 s, 6 s              8 s, 9 s
placement                    6 s, 9 s        25 s, 45 s      27 s, 42 s            59 s, 105 s
clock tree                   4 s, 6 s        20 s, 36 s      16 s, 28 s            36 s, 60 s
global routing               2 s, 4 s        17 s, 30 s      17 s, 30 s            34 s, 61 s
detailed routing and fill    3 s, 5 s        53 s, 99 s      32 s, 60 s            74 s, 138 s
final reports and GDS        5 s, 6 s        28 s, 36 s      40 s, 48 s            75 s, 99 s
===========================  ==============  ==============  ====================  ==================

The runs of the read DMA's registered queue heads are listed below. They were made on 2026-12-22 on the
shared eight-core machine at a load average of 10 to 13, one at a time with at most two jobs (JOBS=2,
FORMAL_JOBS=2, SYNTH_THREADS=2, NUM_CORES=2). 8908aa3 is the RTL with the head registers, and ae92229 the RTL
before them. The test builds compiled through the object cache of earlier builds, except the top-level
testbench's, whose build took 293 s of the first top-level run.

=====================================================================  =======  ==================================  =======  ======
run                                                                    RTL      result                              wall, s  CPU, s
=====================================================================  =======  ==================================  =======  ======
make lint                                                              8908aa3  passed                              74       59
make test SUITE=dma JOBS=2                                             8908aa3  7 of 7 passed, 1,000 R beats per    7        8
                                                                                1,000 cycles at 200 cycles latency
make formal PROOF="dma_read dma_hazard"                                8908aa3  5 of 5 passed                       232      212
make formal PROOF="dma_write_proof dma_write_stream dma_write_cover"   8908aa3  3 of 3 passed                       102      85
make test TEST=top_random_all                                          8908aa3  passed                              339      437
make test TEST=top_read_error                                          8908aa3  passed                              9        7
make test TEST=top_reset_read                                          8908aa3  passed                              16       15
make test TEST=top_tile_k2_ov0                                         8908aa3  passed                              9        7
make synth TOP=dgv_dma_flat FILELIST=dv/unit/rdma/dma_flat.f           ae92229  met, +311 ps before buffering,      9        7
                                                                                +218 ps in the layout estimate
make synth TOP=dgv_dma_flat FILELIST=dv/unit/rdma/dma_flat.f           8908aa3  met, +344 ps before buffering,      9        7
                                                                                +394 ps in the layout estimate
make pnr UNIT=dgv_dma_flat                                             8908aa3  met, +1,252 ps setup at WC, +34 ps  232      189
                                                                                hold at BC, no DRC violation, no
                                                                                unrouted net
make equiv UNIT=dgv_dma_flat                                           8908aa3  passed                              30       22
make mutants MUTANT=id for rows 91 to 99, one at a time                8908aa3  9 of 9 killed                       76       80
=====================================================================  =======  ==================================  =======  ======

On ae92229 the worst path of dgv_dma_flat runs from the read pointer of a read client's pending queue to a
slot register of the read DMA. On 8908aa3 it runs from one client's head register through the hazard compare
and the AR arbiter to the load of another client's head register, and the slot registers are no longer among
its 200 worst endpoints.

The runs below were made on 2026-12-22 on the eight-core machine at a load average of about 5 to 11, one at
a time, with synthesis on two threads (SYNTH_THREADS=2) and the layout on two cores (NUM_CORES=2). 4ae0528
is the store RTL in which the first-pass copy of the north border edge is a unit of its own above group 0,
and the PE is unchanged. On that RTL make lint, make elab, make test SUITE=nodeplane, make test SUITE=engine
and eight top-level tests (top_tile_edge, top_tile_edge_groups, top_random_edge_groups,
top_random_edge_groups_hops1, top_tile_k3_ov6, top_hier_k2_three_levels, top_half_res_hier and
top_util_hier) passed, and top_util_hier gave 87.94 % in 403,462 cycles, as before.

=================================================  =======  ==============================  ===========  =======  ==========
run                                                RTL      result                          wall         CPU, s   memory, GB
=================================================  =======  ==============================  ===========  =======  ==========
make synth TOP=dgv_np_group                        4ae0528  met, +220 ps before             9 s          14       0.6
FILELIST=dv/unit/nodeplane/np_group.f                       buffering, +209 ps in the
                                                            layout estimate
make synth TOP=dgv_np_north_copy                   4ae0528  met, +1,427 ps before           1 s          1        0.1
FILELIST=dv/unit/nodeplane/nodeplane_rtl.f                  buffering, +1,377 ps in the
                                                            layout estimate
make pnr UNIT=dgv_pe                               4ae0528  met, +635 ps setup at WC,       59 s         69       0.4
                                                            +21 ps hold at BC
make pnr UNIT=dgv_np_group                         4ae0528  met, +588 ps setup at WC,       3 min 14 s   303      2.1
                                                            +22 ps hold at BC
make pnr-abstract TOP=dgv_np_group                 4ae0528  written                         11 s         18       0.9
make equiv UNIT=dgv_np_group                       4ae0528  passed                          22 s         28       0.6
make pnr UNIT=dgv_np_array16_flat                  4ae0528  met, +374 ps setup at WC,       3 min 4 s    269      2.1
                                                            +35 ps hold at BC
make equiv UNIT=dgv_np_array16_flat                4ae0528  passed                          53 s         64       0.5
make pnr UNIT=dgv_np_array_flat                    4ae0528  met, +188 ps setup at WC,       5 min 51 s   551      3.3
                                                            +32 ps hold at BC
make equiv UNIT=dgv_np_array_flat                  4ae0528  passed                          1 min 31 s   93       0.7
make prove MUTANT=75                               4ae0528  equivalent, both setups         1 min 8 s    73       0.1
                                                            proved by k-induction
=================================================  =======  ==============================  ===========  =======  ==========

Every layout above routes with no DRC violation and no unrouted net. Against the runs on 78f869b the group
has 8,178 fewer cells and the same die, and the unit of groups and core holds the copy and its chains. The
worst setup path at 64 rows now runs from a tile register of the sequencer to the seed_ready port, with
+188 ps against +303 ps before, and the worst hold path at BC, with 32 ps, runs between two registers of a
group's return chain. Neither lies in the copy. Mutant row 75 was proved again, because the group now holds
the south copy alone. The whole design was
not synthesized again on 4ae0528, and make gate-sim and make gate-reset were not run on it.

The runs below were made on 2026-12-22 on five cores of the shared eight-core machine while other work ran
on the remaining three, with at most three jobs at a time (JOBS=3, SYNTH_THREADS=3, NUM_CORES=3, and
NUM_CORES=2 for dgv_pe). 4f92096 is the store RTL in which the seed writer compares against a last parent
column registered a cycle after the tile and a window end kept beside the window base, and the staging word
of the seed port follows the port while the writer is idle. The five top-level tests (top_hier_k2_three_levels,
top_half_res_hier, top_hier_max_cost, top_util_hier and top_seeds_read) ran from one selection file in one
build of the top-level testbench, and top_util_hier gave 87.94 % in 403,462 cycles, as before. make format
reported no file to reformat. The PE and group layouts were made again because the store units place the
group's abstract, and each make pnr run includes the abstract of the block that it places.

==========================================  =======  ==============================  ===========  =======
run                                         RTL      result                          wall         CPU, s
==========================================  =======  ==============================  ===========  =======
make lint                                   4f92096  passed                          1 min 18 s   79
make test SUITE=nodeplane JOBS=3            4f92096  32 of 32 passed                 2 min 31 s   411
make test SUITE=engine JOBS=3               4f92096  37 of 37 passed                 6 min 35 s   1,159
make test SELECT=(five top-level tests)     4f92096  5 of 5 passed                   5 min 22 s   660
make synth                                  4f92096  met, +8.0 ps before             3 min 47 s   512
                                                     buffering, no negative slack,
                                                     +23 ps in the layout estimate
make gate-sim                               4f92096  passed, 64x32 block job         1 min 1 s    97
                                                     bit-exact in 5,473 cycles
make gate-reset                             4f92096  passed                          6 s          21
make pnr UNIT=dgv_pe                        4f92096  met, as on 4ae0528              1 min 15 s   85
make pnr UNIT=dgv_np_group                  4f92096  met, as on 4ae0528              2 min 45 s   318
make pnr UNIT=dgv_np_array16_flat           4f92096  met, +353 ps setup at WC,       2 min 49 s   296
                                                     +30 ps hold at BC
make equiv UNIT=dgv_np_array16_flat         4f92096  passed                          51 s         56
make pnr UNIT=dgv_np_array_flat             4f92096  met, +261 ps setup at WC,       4 min 54 s   548
                                                     +25 ps hold at BC
make equiv UNIT=dgv_np_array_flat           4f92096  passed                          1 min 26 s   94
==========================================  =======  ==============================  ===========  =======

Every layout above routes with no DRC violation and no unrouted net. make synth on 322df79, the RTL before
the seed writer's registered bounds, missed by 140.6 ps before buffering (doc/known_issues.rst), and the time
of that run was not recorded. The synthesis of 4f92096 took 12.1 GB at most.

The runs below were made on 2026-12-23 on the shared eight-core machine, with two layouts at a time on two
cores each (NUM_CORES=2, SYNTH_THREADS=2) and the whole design on three threads, while tests of other trees
used the remaining cores. 15af767 is the RTL with the flush mask on every unit's done, ea08cc9 adds the
reset register in front of each unit, the scheduler's registered update sum and the layout sequence's single
page adder. Wall times include synthesis of the unit, and processor times were not recorded.

==========================================  =======  ==============================  ===========
run                                         RTL      result                          wall
==========================================  =======  ==============================  ===========
make pnr UNIT=dgv_pe                        15af767  met, as on 4ae0528              not recorded
make pnr UNIT=dgv_np_group                  15af767  met, as on 4ae0528              not recorded
make pnr UNIT=dgv_np_array16_flat           15af767  met, +362 ps setup at WC,       6 min 38 s
                                                     +37 ps hold at BC
make equiv UNIT=dgv_np_array16_flat         15af767  passed                          1 min 2 s
make pnr UNIT=dgv_np_array_flat             15af767  met, +253 ps setup at WC,       6 min 56 s
                                                     +18 ps hold at WC
make equiv UNIT=dgv_np_array_flat           15af767  passed                          1 min 28 s
make pnr UNIT=dgv_engine_ctrl_flat          15af767  met, +1,256 ps setup at WC      1 min 14 s
make equiv UNIT=dgv_engine_ctrl_flat        15af767  passed                          3 s
make pnr UNIT=dgv_pyramid_flat              15af767  met, +830 ps setup at WC        2 min 36 s
make equiv UNIT=dgv_pyramid_flat            15af767  passed                          15 s
make pnr UNIT=dgv_boundary_flat             15af767  met, +423 ps setup at WC,       3 min 14 s
                                                     +12 ps hold at BC
make equiv UNIT=dgv_boundary_flat           15af767  passed                          17 s
make pnr UNIT=dgv_postfilter_flat           15af767  met, +601 ps setup at WC        2 min 48 s
make equiv UNIT=dgv_postfilter_flat         15af767  passed                          8 s
make pnr UNIT=dgv_upsample_flat             15af767  met, +496 ps setup at WC        4 min 17 s
make equiv UNIT=dgv_upsample_flat           15af767  passed                          16 s
make pnr UNIT=dgv_cost_flat                 15af767  met, +587 ps setup at WC,       7 min 18 s
                                                     +12 ps hold at BC
make equiv UNIT=dgv_cost_flat               15af767  passed                          1 min 2 s
make pnr UNIT=dgv_select_flat               ea08cc9  met, +684 ps setup at WC        5 min 34 s
make equiv UNIT=dgv_select_flat             ea08cc9  passed                          1 min 22 s
make pnr UNIT=dgv_sched_flat                ea08cc9  met, +542 ps setup at WC        1 min 30 s
make equiv UNIT=dgv_sched_flat              ea08cc9  passed                          4 s
make synth                                  ea08cc9  missed, −133 ps before          about 4 min
                                                     buffering, +26 ps in the        (525 s CPU)
                                                     layout estimate
make gate-sim                               ea08cc9  passed, 64x32 block job         about 1 min
                                                     bit-exact in 5,459 cycles
make gate-reset                             ea08cc9  passed                          about 1 min
==========================================  =======  ==============================  ===========

Every layout above routes with no DRC violation and no unrouted net, and the README gives every figure of
each. make synth on the reset registers without the scheduler's two changes missed by 54.9 ps before buffering
and by 9 ps in the layout estimate, on the scheduler's page sums and update count, and synthesis then kept
each reset register apart, because it had joined 13 of the 18 into others that drove several units. Its peak
memory was 11.0 GB on ea08cc9.

The runs below were made on 2026-12-23 on the same machine. 944b656 registers the boundary unit's level sizes a
cycle before its tile-count terms, keeps its next region base as an address, and holds the scheduler's drain in
a register of its own. 76db129 refills the upsampler's read request register only once it is empty, ae1276b
gives the cost channel's readiness query one-hot base slots, and f59e68d holds all of these. Wall times include
synthesis of the unit.

==========================================  =======  ==============================  ===========
run                                         RTL      result                          wall
==========================================  =======  ==============================  ===========
make synth                                  79f95c7  missed, −133.0 ps before        not recorded
                                                     buffering, +26 ps in the        (983 s CPU)
                                                     layout estimate
make synth                                  944b656  missed, −30.4 ps before         about 14 min
                                                     buffering, +40 ps in the        (986 s CPU)
                                                     layout estimate
make synth                                  f59e68d  met, +19.5 ps before            about 7 min
                                                     buffering, +43 ps in the        (1,108 s CPU)
                                                     layout estimate
make gate-sim                               f59e68d  passed, 64x32 block job         about 2 min
                                                     bit-exact in 5,459 cycles
make gate-reset                             f59e68d  passed                          17 s
make pnr UNIT=dgv_boundary_flat             944b656  met, +716 ps setup at WC,       4 min 55 s
                                                     +15 ps hold at BC
make equiv UNIT=dgv_boundary_flat           944b656  passed                          28 s
make pnr UNIT=dgv_sched_flat                944b656  met, +533 ps setup at WC        2 min 19 s
make equiv UNIT=dgv_sched_flat              944b656  passed                          9 s
make pnr UNIT=dgv_upsample_flat             76db129  met, +489 ps setup at WC,       about 9 min
                                                     +14 ps hold at BC
make equiv UNIT=dgv_upsample_flat           76db129  passed                          about 30 s
make pnr UNIT=dgv_cost_flat                 ae1276b  met, +785 ps setup at WC,       17 min 36 s
                                                     +14 ps hold at BC
make equiv UNIT=dgv_cost_flat               ae1276b  passed                          about 2 min
==========================================  =======  ==============================  ===========

The worst paths of the run on 79f95c7 went from the boundary unit's level register through the level's width
and height and the overlap and pitch sums into its registered tile-count terms, and the next ran from the
scheduler's state through the read DMA's request ready into the upsampler's request registers (−8.5 ps). On
944b656 the worst path went from the cost channel's base slot register through the slot rings' readiness
query and the walk's issue into its pair registers. On f59e68d the worst paths are the PEs' norm multiplies.
A further run on 944b656 that kept the PE apart as a module of its own missed by 658 ps on the PEs' message
sums, and that setting was not kept. Each layout above routes with no DRC violation and no unrouted net. The
boundary unit alone went from +10 ps before buffering to −11.5 ps on the first of its changes, on the add of
the scratch base into each region base, which its second change removes.

8.8 Processor time of a clean run
---------------------------------

The clean run of .ci/run on a clone of this release's tree took 40 min 3 s and 17,293 s of processor time on
eight idle cores (2026-12-21), spent as listed below. The builds and tests are the sums that tools/run_tests.py
prints, and the proofs the process time of their 22 runs. The rest was not measured step by step.

==================================================  ========
part                                                CPU, s
==================================================  ========
test step, 15 builds                                3,830
test step, 236 tests                                4,131
second simulator, builds and 29 tests               1,206
coverage step, 13 builds                            2,184
coverage step, 39 tests                             777
formal, 22 runs                                     2,434
mutants, lint, synthesis lint, model and the rest   2,731
total                                               17,293
==================================================  ========

The top level alone took 985 s to build, 3,022 s for its 68 tests, 951 s for its coverage build and about
973 s for its twelve tests in the second simulator. Each of the two engine builds (ChainHops 2 and 1) took
about 829 s.

The measurements below were all made on 2026-12-21 on the shared eight-core machine while other work ran on
it, so the processor time is the figure to compare, and the load average is given with each.

Each engine build spent 367 s of processor time on one generated file. The test sequence of tb_engine is a
single process that waits on clock edges, and Verilator turns it, with every task it calls inlined, into one
coroutine of about 180,000 lines, which it cannot split. The PE testbench has four such functions of 6,600 to
29,000 lines, and the register, scheduler and post testbenches one each of 6,600 to 19,000 lines.
tools/run_tests.py now compiles every generated file that holds a coroutine of 5,000 lines or
more at the slow level (-O0), as it does the constructors. The figures below were measured at a load average
of 4 to 20, in seconds of processor time for one compile.

========================================  ======  ======
file                                      before  after
========================================  ======  ======
tb_engine test sequence (-O1 before)      371.0   35.6
tb_pe, 29,199-line coroutine (-O2)        52.5    7.5
tb_pe, 9,904-line coroutine (-O2)         18.6    4.0
tb_pe, 9,723-line coroutine (-O2)         15.3    3.1
========================================  ======  ======

A build of tb_engine from an empty object cache took 821 s before the change (tools/run_tests.py --suite
engine --test engine_tile_long --jobs 3, at a load average of about 20), against 829 s in the clean run, and
468 s after it (the same with engine_t8_l64, at a load average of about 15). The change takes about 350 s off
each engine build and about 700 s off the test step. A build of tb_pe from
an empty cache took 235 s, and the three files measured above take about 72 s off it. The coverage builds
already compile at -O0. The tests run the slower process code. Each pair of simulators below was run one
after the other at a load average of about 18, in seconds of processor time.

=====================  ======  ======
test                   before  after
=====================  ======  ======
engine_tile_long       51.8    52.4
engine_t8_l64          23.4    24.1
engine_random_1        30.9    36.4
pe_random_long         5.9     8.0
=====================  ======  ======

The whole engine suite passed after the change (tools/run_tests.py --suite engine --jobs 3 --prune, at a load
average of about 15). Its 36 tests took 516 s of processor time, against 559 s in the clean run, and the
ChainHops 1 build took 410 s through the shared object cache, which may have supplied some of its files. The
whole PE suite also passed, its nine tests in 16 s against 12 s in the clean run.

The register, scheduler and post suites were run whole after the change (tools/run_tests.py --suite regs,
sched and post --jobs 3, from an empty object cache, at a load average of about 15), and every test passed.
Their builds and tests are compared below with the clean run, in seconds of processor time.

==========  ============  ============  ============  ============
testbench   build, clean  build, after  tests, clean  tests, after
==========  ============  ============  ============  ============
tb_regs     72.0          65.7          3.8           4
tb_sched    56.3          43.4          0.4           1
tb_post     95.9          59.9          2.3           5
==========  ============  ============  ============  ============

The coverage builds of tb_select and tb_nodeplane now run at -O1, like that of tb_top. The build of
tb_select and its two coverage tests were run at both levels with the runner of make coverage at a load
average of about 18, and the merged coverage data of the two runs were identical. The build of tb_nodeplane
and its three coverage tests were run at -O1 only, at a load average of about 18, and are compared below with
the -O0 figures of the clean run on idle cores, which favour -O0.

=====================  ============  ============
build or test          -O0, CPU, s   -O1, CPU, s
=====================  ============  ============
tb_select build        84.2          127.9
select_slow_writes     84.7          10.4
select_buffer_wait     174.4         24.2
total                  343.3         162.5
tb_nodeplane build     199.2         256.2
its three tests        101.5         12.1
total                  300.7         268.3
=====================  ============  ============

Four more top-level tests were shortened, as listed below. Each keeps its frame, tiles, levels and memory
settings and every check. The second outer iteration of a job already imports the exports of the first, and
top_slow_export_responses still changes level with every scratch write response held for 3000 cycles. In the
random sequence of top_random_post, the queued groups are now of one, one, one, two and one job, so five jobs
keep its only queued pair. The group of four post-pass jobs that its six-job line was first kept for is no
longer drawn. Each old and new line was run on the same tb_top build at a load average of about 20, and all
eight runs passed. The simulated time is given at the $finish of each run.

=========================  ==============================  ===========  ===========  ========  ========
test                       change                          time before  time after   CPU, s    CPU, s
                                                                                     before    after
=========================  ==============================  ===========  ===========  ========  ========
top_tile_t32_l16           K = 2 instead of 3              627 us       427 us       113.9     82.4
top_behind_tile            K = 2 instead of 3 for its      755 us       636 us       146.1     115.3
                           first tile-based job
top_random_post            5 jobs instead of 6             631 us       529 us       114.8     96.0
top_slow_export_responses  K = 2 instead of 3              1,097 us     822 us       189.1     141.0
total                                                                                563.9     434.7
=========================  ==============================  ===========  ===========  ========  ========

The other tests named for shortening keep their lines. top_tile_t4_l128 needs its three tile columns for a
tile with neighbours on both sides. The middle level of top_hier_k2_three_levels needs a frame of more than
128 rows for its second tile row, so its frame can shrink by little. The target measurements (top_util_hier,
top_util_hier_l16_t32, top_util_hier_l16_t4, top_util_block and the accuracy tests) keep their sizes.

With these changes a clean run of this tree is estimated at about 16,100 s of processor time on eight idle
cores: about 3,000 s for the test step's builds, 3,970 s for its tests, 2,290 s for the coverage builds,
460 s for the coverage tests, and the other parts as above. The estimate takes the savings measured under load
as they are. No clean eight-core run of this tree was made. The top level alone (its two builds, its tests
in both simulators and its coverage tests, about 5,960 s) and the proofs (2,434 s) come to about 8,400 s,
so the figure of 8,000 s cannot be reached without fewer or shorter top-level tests or proofs. On two cores
the estimate is at least 8,000 s of wall-clock time, even if no core is ever idle.

The following were considered and not made.

* One coverage build of each of the ten small unit testbenches (all but tb_top, tb_engine, tb_nodeplane
  and tb_model), serving both the test and the coverage step. In the clean run their test builds took
  869 s and their coverage builds 633 s, their test-step runs 210 s and their coverage runs 387 s. A build
  with counters at the test step's level is expected to cost somewhat more than the test build, and the
  counters add about a quarter to each run (section 8.2). The saving is estimated at 500 to 800 s. It was not
  made, because the coverage step could not be run whole on the changed runner in the time available.
* Compiling without the object cache where no later build of the run can reuse the objects (tb_top,
  tb_engine and every coverage build, about 900 compiles). Seven compiles of tb_top files through an empty
  cache took between 0.1 s less and 0.7 s more each than without it (0.26 s more on average), so the saving
  is estimated at about 230 s, but the measurement is too noisy to act on.
* Single-threaded runs in the second simulator. top_tile_k2_ov0 took 63.4 s of processor time (62 s
  wall-clock) with the simulator's default and 81.4 s (66 s) with one thread, so the default is kept.
* The proofs start longest first and each takes one core, so they do not wait for one another. Their
  processor time is set by what they prove, and it was not changed.
* make lint took 117 s of processor time (123 s wall-clock) on its own at a load average of about 18. The
  mutant step and synthesis lint were not measured apart.

A run restricted to two cores was made on 2026-12-21 from a clean clone of commit 0d4935f (taskset -c 6,7,
nice -n 5, empty HOME, no object cache, .ci/run itself), while other work ran on the other six cores. It
started at 23:58 UTC at a load average of 8 and was stopped after 46 min 16 s, at a load average of 6 to 17
during the run, with 5,401 s of processor time spent. By then lint (309 s), synthesis lint (15 s) and formal
(all 22 runs passed, 2,617 s, 2,465 s of process time) had passed, and the test step had built 10 of its 15
testbenches and finished none of its tests. The builds are listed below in seconds of processor time.

==============  =========  ==========  ==========
testbench       clean run  two cores   two cores,
                before                 wall
==============  =========  ==========  ==========
tb_top          984.8      1,018.8     2,150
tb_engine       829.1      445.4       1,006
tb_engine, 1    828.4      470.0       1,963
tb_nodeplane    291.4      274.0       2,713
tb_rdma         88.8       58.5        2,089
tb_post         95.9       63.2        2,253
tb_boundary     81.8       51.6        2,288
tb_sched        56.3       45.6        2,344
tb_wdma         56.0       49.8        2,605
tb_ram          6.2        5.6         2,719
==============  =========  ==========  ==========

The wall-clock column is the time from the start of the test step to the end of each build. At the rate of
that run, the whole of .ci/run on two cores would take more than two hours.

The clean run of .ci/run on a clone of the final tree of this release took 37 min 51 s and 16,255 s of
processor time (15,454 s user, 801 s system) on eight cores, on 2026-12-22, with no other work on the
machine. The step times were test 1,447 s, test-team-sim 191 s, coverage 370 s, mutants 263 s, lint 275 s,
elab 12 s and formal 1,143 s. The test step ran 243 tests and failed on top_tile_edge_groups alone, which
was then listed in dv/tests/known_fail.list. The other steps passed.

8.9 Regression
--------------

make regress runs every test of every list in dv/tests, on the seeds of the lists, in the simulator named by
SIM. It holds every test that make test ran before the CI selection, the tests of the selection and the nine
top-level tests of dv/tests/top_long.list. These run the seven shortened tests of section 8.4 at their
lengths before shortening, and two of them also at an intermediate length. Each keeps the seed and the other
plusargs of its shorter test, and differs only in the job count, tile count or outer iteration count listed
below.

=============================  =========================  ==================================================
regression test                shorter test               length
=============================  =========================  ==================================================
top_random_all_six             top_random_all             six jobs (+JOBS=6) instead of three
top_random_post_six            top_random_post            six jobs (+JOBS=6) instead of five
top_random_post_eight          top_random_post            eight jobs (+JOBS=8) instead of five
top_random_block_eight         top_random_block           eight jobs (+JOBS=8) instead of four
top_tile_t32_l16_k3            top_tile_t32_l16           K = 3 (+OUTER=3) instead of 2
top_behind_tile_k3             top_behind_tile            K = 3 (+OUTER=3) instead of 2 for its first
                                                          tile-based job
top_hier_k2_three_levels_t8    top_hier_k2_three_levels   T = 8 (+T=8) instead of 4
top_slow_export_responses_k3   top_slow_export_responses  K = 3 (+OUTER=3) instead of 2, at T = 4
top_slow_export_responses_t8   top_slow_export_responses  K = 3 and T = 8 (+OUTER=3 +T=8) instead of K = 2
                                                          and T = 4
=============================  =========================  ==================================================

top_slow_export_responses_t8 runs its hierarchical job at L = 64 and T = 8, the store's full 512 nodes,
while every scratch write response is held for 3000 cycles. The write DMA's table of 16 writes then
fills with slow scratch writes while selection writes the node results of full tiles.

The four tests added last were run on 2026-12-23 with make test TEST=<test> TEST_TIMEOUT=1800 and a shared
object cache, at most two at a time, on one tb_top build of 9405758 at a load average of 9 to 15. All four
passed. The table below gives the processor time of the simulator and the cycle at which the last job ended.
Each took less than 300 s, so none has a limit of its own. The figures of the same lengths in section 8.4
were taken on an earlier tree.

=============================  ====  ====================  =======  ======
test                           jobs  last job ends, cycle  wall, s  CPU, s
=============================  ====  ====================  =======  ======
top_random_block_eight         8     314,460               92.1     91.8
top_random_post_eight          8     346,339               97.1     96.9
top_hier_k2_three_levels_t8    1     364,721               120.5    119.1
top_slow_export_responses_t8   1     527,990               149.9    148.5
total                                                               456.3
=============================  ====  ====================  =======  ======

A regression test that fails is listed in dv/tests/known_fail.list and doc/known_issues.rst like any other,
and the runner reports it as a known failure. make regress DRY_RUN=1 and make test DRY_RUN=1 list the builds
and tests that each would run without running them. make test SUITE=<suite> and make test TEST=<test> still
run a whole list or one test of any list, so the make commands that the README gives for its measurements
are unchanged.

New tests go into their list, and into dv/tests/ci.select if CI is to run them. A top-level test of a
second tb_top build (for example one at ChainHops 1) belongs in make regress only, because each distinct
top-level build adds about 1,000 s of processor time to CI.

make regress DRY_RUN=1 lists 266 tests in 18 builds, and make test DRY_RUN=1 lists 173 tests in 14 builds.
The dry run also gives the limit of each test that has one of its own. make regress passed on the release
tree with the 253 tests it then held, as section 8.2.7 gives. It has not been run as a whole since the four
tests above were added.

8.10 Where each test runs
-------------------------

The table below gives every test of dv/tests and the make target that runs it: make test (dv/tests/ci.select),
make test for the coverage report (dv/coverage/units.select and top.select) and make test-team-sim
(dv/tests/team_sim.select). A test in none of them runs in make regress only, and make regress runs every
test. The table is printed by dv/tests/locations.py from the lists and selections, and python3
dv/tests/locations.py --counts prints the counts.

==================================  ============  ==================================================
test                                testbench     runs in
==================================  ============  ==================================================
boundary_tile_l64_ov0               tb_boundary   make test
boundary_tile_l16_ov8               tb_boundary   make test (coverage selection)
boundary_tile_l37_ov6               tb_boundary   make test
boundary_hier_l128_ov4              tb_boundary   make test
boundary_hier_half_l64              tb_boundary   make test (coverage selection)
boundary_hier_ov0                   tb_boundary   make test (coverage selection)
boundary_wide_l16                   tb_boundary   make test (coverage selection)
boundary_slow_memory                tb_boundary   make test
boundary_fast_store                 tb_boundary   make test
boundary_flush                      tb_boundary   make test (coverage selection)
boundary_flush_early                tb_boundary   make test
boundary_late_release               tb_boundary   make test
boundary_slow_responses             tb_boundary   make test
cost_census5                        tb_cost       make test
cost_census7_odd                    tb_cost       make test (coverage selection), make test-team-sim
cost_census9_blend                  tb_cost       make test
cost_smallest_frame                 tb_cost       make test (coverage selection)
cost_odd_sizes                      tb_cost       make test
cost_level4                         tb_cost       make test (coverage selection)
cost_coarse_only                    tb_cost       make test
cost_left_edge_ad                   tb_cost       make test
cost_census_only                    tb_cost       make test
cost_flush                          tb_cost       make test
cost_backpressure                   tb_cost       make test
cost_page_crossing                  tb_cost       make test
cost_rate_l64                       tb_cost       make test
cost_rate_l128                      tb_cost       make test
cost_rate_l16                       tb_cost       make test
cost_slow_consumer                  tb_cost       make test
cost_widest_frame                   tb_cost       make test
cost_tallest_frame                  tb_cost       make test
cost_flush_first_beat               tb_cost       make test
cost_few_reads                      tb_cost       make test
cost_random_a                       tb_cost       make test
cost_random_b                       tb_cost       make test (coverage selection)
cost_random_c                       tb_cost       make test
cost_read_footprint                 tb_cost       make test
cost_reset_pulse                    tb_cost       make test
cost_base_1mb                       tb_cost       make test
cost_base_4gb                       tb_cost       make test
rdma_random                         tb_rdma       make test (coverage selection)
rdma_random_2                       tb_rdma       make test
rdma_long                           tb_rdma       make test, make test-team-sim
wdma_random                         tb_wdma       make test
wdma_random_2                       tb_wdma       make test (coverage selection)
wdma_long                           tb_wdma       make test, make test-team-sim
wdma_flush                          tb_wdma       make test
engine_t8_l64                       tb_engine     make test-team-sim
engine_t4_l128                      tb_engine     make regress only
engine_t32_l16                      tb_engine     make regress only
engine_edge                         tb_engine     make test
engine_flat                         tb_engine     make regress only
engine_max_cost                     tb_engine     make test (coverage selection)
engine_random_1                     tb_engine     make regress only
engine_random_2                     tb_engine     make regress only
engine_random_3                     tb_engine     make regress only
engine_tile_ov4                     tb_engine     make regress only
engine_tile_ov0                     tb_engine     make regress only
engine_tile_edges                   tb_engine     make regress only
engine_tile_long                    tb_engine     make regress only
engine_tile_seeded                  tb_engine     make test (coverage selection)
engine_t4_l16                       tb_engine     make test
engine_slow_writes                  tb_engine     make test (coverage selection)
engine_export_flush                 tb_engine     make regress only
engine_costbound_l128_t4_r21        tb_engine     make regress only
engine_heights_ns                   tb_engine     make regress only
engine_tile_levels_ov0              tb_engine     make regress only
engine_tile_levels_ov10             tb_engine     make regress only
engine_max_cost_l2                  tb_engine     make regress only
engine_max_cost_l3                  tb_engine     make test
engine_max_cost_l4_half             tb_engine     make test
engine_seeded_hier                  tb_engine     make regress only
engine_costbound_l128_t4_r21_hops1  tb_engine     make regress only
engine_heights_ns_hops1             tb_engine     make regress only
engine_tile_levels_ov0_hops1        tb_engine     make regress only
engine_tile_levels_ov10_hops1       tb_engine     make regress only
engine_max_cost_l2_hops1            tb_engine     make regress only
engine_max_cost_l3_hops1            tb_engine     make regress only
engine_max_cost_l4_half_hops1       tb_engine     make regress only
engine_seeded_hier_hops1            tb_engine     make regress only
engine_t4_l128_hops1                tb_engine     make regress only
engine_tile_seeded_hops1            tb_engine     make regress only
engine_export_flush_hops1           tb_engine     make regress only
engine_t32_l16_hops16               tb_engine     make regress only
model_dpi                           tb_model      make test, make test-team-sim
nodeplane_t8_l64                    tb_nodeplane  make test, make test-team-sim
nodeplane_t4_l128                   tb_nodeplane  make test (coverage selection)
nodeplane_t32_l16                   tb_nodeplane  make test
nodeplane_t6_l85                    tb_nodeplane  make test
nodeplane_t16_l32                   tb_nodeplane  make test
nodeplane_t30_l17                   tb_nodeplane  make test
nodeplane_t10_l51                   tb_nodeplane  make test
nodeplane_period_t8_l64             tb_nodeplane  make test
nodeplane_period_t4_l128            tb_nodeplane  make test
nodeplane_period_t32_l16            tb_nodeplane  make test
nodeplane_flush                     tb_nodeplane  make test
nodeplane_flush_t4_l100             tb_nodeplane  make test (coverage selection)
nodeplane_flush_t32_l16             tb_nodeplane  make test
nodeplane_stream_t4_l16             tb_nodeplane  make test
nodeplane_stream_t8_l24             tb_nodeplane  make test
nodeplane_export_t8_l64             tb_nodeplane  make regress only
nodeplane_export_t4_l128            tb_nodeplane  make test
nodeplane_export_t32_l16            tb_nodeplane  make regress only
nodeplane_export_t6_l85             tb_nodeplane  make regress only
nodeplane_export_t16_l32            tb_nodeplane  make regress only
nodeplane_export_t30_l17            tb_nodeplane  make regress only
nodeplane_export_t10_l51            tb_nodeplane  make regress only
nodeplane_export_hold_t32_l16       tb_nodeplane  make test
nodeplane_export_hold_t16_l32       tb_nodeplane  make regress only
nodeplane_export_done_t8_l64        tb_nodeplane  make regress only
nodeplane_export_done_t4_l16        tb_nodeplane  make test (coverage selection)
nodeplane_export_flush_t8_l64       tb_nodeplane  make regress only
nodeplane_export_flush_t4_l16       tb_nodeplane  make test
nodeplane_export_watchdog_t4_l16    tb_nodeplane  make test
nodeplane_idle_hold_t8_l32          tb_nodeplane  make test
nodeplane_idle_hold_export_t4_l16   tb_nodeplane  make test
nodeplane_promote_west_t4_l16       tb_nodeplane  make test
pe_random                           tb_pe         make test
pe_random_long                      tb_pe         make test, make test-team-sim
pe_norm_forwarded                   tb_pe         make test (coverage selection)
pe_norm_clamp_l16                   tb_pe         make test
pe_norm_clamp_l64                   tb_pe         make test
pe_norm_clamp_l128                  tb_pe         make test
pe_norm_clamp_l23                   tb_pe         make test
pe_norm_clamp_l67                   tb_pe         make test
pe_norm_clamp_l126                  tb_pe         make test
post_threshold                      tb_post       make test (coverage selection)
post_median                         tb_post       make test
post_clusters                       tb_post       make test
post_odd                            tb_post       make test
post_wide                           tb_post       make test
post_odd_range                      tb_post       make test
post_slow_memory                    tb_post       make test
post_half_lut0                      tb_post       make test
post_half_lut1                      tb_post       make test (coverage selection)
post_half_wide                      tb_post       make test (coverage selection)
post_half_flat                      tb_post       make test
post_half_odd_range                 tb_post       make test, make test-team-sim
post_half_odd_high                  tb_post       make test (coverage selection)
post_half_seed                      tb_post       make test
post_half_slow_memory               tb_post       make test
post_half_backpressure              tb_post       make test (coverage selection)
post_flush                          tb_post       make test
post_flush_full                     tb_post       make test (coverage selection)
post_half_flush_slow                tb_post       make test (coverage selection)
post_two_jobs                       tb_post       make test
ram_random                          tb_ram        make test (coverage selection)
ram_random_long                     tb_ram        make test, make test-team-sim
regs_map                            tb_regs       make test (coverage selection)
regs_irq                            tb_regs       make test (coverage selection)
regs_reject                         tb_regs       make test (coverage selection)
regs_random                         tb_regs       make test, make test-team-sim
regs_queue                          tb_regs       make test (coverage selection)
regs_r10                            tb_regs       make test
regs_abort                          tb_regs       make test
regs_reset                          tb_regs       make test
sched_block                         tb_sched      make test
sched_rows116                       tb_sched      make test
sched_tile                          tb_sched      make test
sched_hier                          tb_sched      make test (coverage selection)
sched_read_error                    tb_sched      make test
sched_write_error                   tb_sched      make test
sched_abort                         tb_sched      make test (coverage selection)
sched_fault_tie                     tb_sched      make test
sched_post                          tb_sched      make test (coverage selection)
sched_random                        tb_sched      make test, make test-team-sim
select_random                       tb_select     make test, make test-team-sim
select_full_rate                    tb_select     make test
select_slow_writes                  tb_select     make test (coverage selection)
select_random_long                  tb_select     make regress only
select_buffer_wait                  tb_select     make test (coverage selection)
select_writes_10pc                  tb_select     make test
select_reset_pulse                  tb_select     make test
top_regs                            tb_top        make test (coverage selection), make test-team-sim
top_reject                          tb_top        make regress only
top_queue                           tb_top        make regress only
top_queue_full                      tb_top        make regress only
top_five_jobs                       tb_top        make regress only
top_poll_queued                     tb_top        make test
top_read_error                      tb_top        make test
top_read_error_count_decerr         tb_top        make test
top_write_error                     tb_top        make test
top_write_error_count_decerr        tb_top        make test
top_abort                           tb_top        make test
top_reset_submit                    tb_top        make test
top_reset_read                      tb_top        make test
top_reset_write                     tb_top        make test
top_reset_zigzag                    tb_top        make regress only
top_held_export_error               tb_top        make test
top_held_map_error                  tb_top        make test
top_held_read_error                 tb_top        make test
top_held_abort                      tb_top        make test, make test-team-sim
top_flush_points                    tb_top        make regress only
top_last_zigzag_abort               tb_top        make regress only
top_held_command_abort              tb_top        make test (coverage selection), make test-team-sim
top_held_command_error              tb_top        make test (coverage selection)
top_flush_error_tile_end            tb_top        make test
top_abort_block_release             tb_top        make regress only
top_abort_tile_end                  tb_top        make test
top_reset_export                    tb_top        make regress only
top_flush_error_tile_end_hops16     tb_top        make regress only
top_abort_block_release_hops16      tb_top        make regress only
top_abort_tile_end_hops16           tb_top        make regress only
top_reset_export_hops16             tb_top        make regress only
top_block_64x32                     tb_top        make test, make test-team-sim
top_block_2048x64                   tb_top        make regress only
top_block_odd_size                  tb_top        make test
top_block_overlap                   tb_top        make regress only
top_block_t8_l64                    tb_top        make regress only
top_block_t4_l128                   tb_top        make test
top_block_t32_l16                   tb_top        make test
top_block_census_5x5                tb_top        make test
top_block_census_7x7                tb_top        make test
top_block_census_9x7                tb_top        make test
top_block_left_edge                 tb_top        make test
top_block_flat                      tb_top        make test
top_block_max_cost                  tb_top        make test
top_block_post_pass                 tb_top        make test
top_block_half_res                  tb_top        make test
top_random_block                    tb_top        make regress only
top_random_post                     tb_top        make regress only
top_random_interleave               tb_top        make regress only
top_tile_k2_ov0                     tb_top        make test
top_tile_k3_ov6                     tb_top        make regress only
top_hier_k2                         tb_top        make regress only
top_hier_max_cost                   tb_top        make regress only
top_half_res_hier                   tb_top        make test
top_half_res_luts                   tb_top        make regress only
top_tile_k2_ov4                     tb_top        make regress only
top_tile_k3_ov0                     tb_top        make regress only
top_tile_128x32                     tb_top        make test (coverage selection)
top_tile_t8_l64                     tb_top        make regress only
top_tile_t4_l128                    tb_top        make regress only
top_tile_t32_l16                    tb_top        make regress only
top_tile_edge                       tb_top        make test
top_tile_remainder                  tb_top        make regress only
top_tile_edge_groups                tb_top        make regress only
top_random_edge_groups              tb_top        make regress only
top_random_edge_groups_2            tb_top        make regress only
top_random_edge_groups_hops1        tb_top        make regress only
top_hier_k2_three_levels            tb_top        make regress only
top_seeds_read                      tb_top        make regress only
top_behind_tile                     tb_top        make regress only
top_boundary_scoreboard             tb_top        make test
top_random_all                      tb_top        make test
top_slow_export_responses           tb_top        make regress only
top_write_pressure_block            tb_top        make test
top_write_pressure_tile             tb_top        make regress only
top_held_exports                    tb_top        make regress only
top_request_mux                     tb_top        make regress only
top_accuracy_block                  tb_top        make test
top_accuracy_hier                   tb_top        make regress only
top_accuracy_hier_textured          tb_top        make test
top_util_block                      tb_top        make regress only
top_util_hier                       tb_top        make test
top_util_hier_l16_t32               tb_top        make regress only
top_util_hier_l16_t4                tb_top        make regress only
top_random_all_six                  tb_top        make regress only
top_random_post_six                 tb_top        make regress only
top_tile_t32_l16_k3                 tb_top        make regress only
top_behind_tile_k3                  tb_top        make regress only
top_slow_export_responses_k3        tb_top        make regress only
top_random_block_eight              tb_top        make regress only
top_random_post_eight               tb_top        make regress only
top_hier_k2_three_levels_t8         tb_top        make regress only
top_slow_export_responses_t8        tb_top        make regress only
==================================  ============  ==================================================
