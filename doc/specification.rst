==========================================
Dungarvan-SDE Stereo Depth Engine: Design
==========================================

1 Design
========

Dungarvan-SDE computes a disparity map and a confidence map for one rectified 8-bit stereo pair per job.
Software writes a job descriptor over AXI4-Lite. The register block checks it, queues it and latches it into
a shadow set when the job starts. The tile and level scheduler walks the job's levels, outer iterations and
tiles and hands each tile to one of two engines. An engine is a node-plane store and 64 buffer-free
processing elements (PEs) that sweep a sliding-bipartite window across the tile. Each engine has its own cost
channel, which computes data costs on the fly from image strips fetched by the read DMA, and its own
pyramid unit and selection unit. Boundary messages between tiles, coarse-level seeds and raw maps pass through
a scratch area in system memory. The write DMA stores the maps.

The block diagram below shows the data path of one job.

.. code-block:: text

    AXI4-Lite --> dgv_regs --> dgv_sched --+--> engine 0 --+
    irq <-------'  (queue,     (levels,    +--> engine 1 --+
                   shadow,      tiles)                     |
                   checks)                                 v
    AXI4 <==> dgv_rdma --> cost channel --> pyramid --> node-plane store <--> 64 PEs --> selection
         <==> dgv_wdma <-------------------------------------------------------------------'

    engine = dgv_cost + dgv_pyramid + dgv_np_array (store and PEs) + dgv_select

There is one clock, 400 MHz on ASAP7 at the slow corner, and one synchronous active-low reset. The interface
(ports, registers, descriptor, memory formats and the outcome of concurrent accesses) is specified in
doc/interface.rst.

2 Algorithm
===========

This section is the arithmetic shared by the RTL and the C reference model. The model follows it bit for bit
in its fixed-point mode. Its double-precision mode runs the same algorithm (costs, schedule, tiles and seeds)
with real-valued messages, norms, beliefs and subpixel fit and no saturation.

2.1 Data cost
-------------

A census code is computed in both images over a window of 5x5, 7x7 or 9x7 pixels (columns by rows).
Pixel coordinates outside the frame are clamped to the nearest edge of the whole frame, never of a tile.
The code holds one bit per window pixel other than the centre, in raster order (rows ascending, columns
ascending within a row), the first pixel in bit 0. A bit is 1 when the window pixel is less than the centre
pixel. The codes are 24, 48 and 62 bits wide.

The level-0 cost of pixel (x, y) at disparity d is defined below.

=====================  ======================================================================
quantity               definition
=====================  ======================================================================
left edge              cost0 = 255 when x − d < 0
Hamming distance       ham = popcount(CL(x, y) xor CR(x − d, y))
absolute difference    ad = min(abs(IL(x, y) − IR(x − d, y)), ad_thresh)
cost                   cost0 = min(255, (w_census · ham + w_ad · ad) >> 2)
=====================  ======================================================================

2.2 Pyramid
-----------

Level l + 1 has W(l+1) = ceil(W(l) / 2) columns and Hgt(l+1) = ceil(Hgt(l) / 2) rows. Its cost is the sum of
the 2x2 block of level-l costs below it, saturated at 32767:

    cost(l+1, x, y, d) = min(32767, cost(l, 2x, 2y, d) + cost(l, 2x+1, 2y, d) + cost(l, 2x, 2y+1, d) + cost(l, 2x+1, 2y+1, d))

At an odd edge the missing column (2x + 1 = W(l)) or row is a copy of the last column or row of level l, so
every sum has four terms. The replication is applied level by level, which is not the same as clamping
level-0 coordinates. The largest sums are 1020 at level 1, 4080 at level 2 and 16320 at level 3, so only
level 4 can saturate. Coarse costs are kept at full width because an 8-bit saturated sum clips every
disparity of a noisy coarse node to 255, and the lowest-d rule then seeds the finer level towards zero.

Disparities stay in full-resolution units at every level. A half-resolution job uses pyramid level 1 as its
finest level f. The levels of a job are f to f + N − 1.

2.3 Message update
------------------

Each node keeps for each of its four edges (0 north, 1 east, 2 south, 3 west) a raw message M_j(d) and a
normalization term n_j. Every value is 16-bit two's complement, and sat16 clamps an exact result to
[−32768, 32767]. One update of node p reads the four incoming raw messages and norms and the data cost D(d)
and writes four outgoing ones, as defined below.

=============  ==========================================================================================
step           definition
=============  ==========================================================================================
incoming       m_j(d) = sat16(M_j(d) − n_j), or 0 for an edge that leaves the image or, in a block-based
               job, the tile
total          tw(d) = D(d) + m_0(d) + m_1(d) + m_2(d) + m_3(d), exact (19 bits), total(d) = sat16(tw(d))
exclusion      h_t(d) = sat16(tw(d) − m_t(d)) for each outgoing edge t
first pass     f_t(d0) = h_t(d0), f_t(d) = min(h_t(d), sat16(f_t(d_prev) + s)) along the pass direction
threshold      thr_t = sat16(min over d of h_t(d) + K)
second pass    b_t(d1) = f_t(d1), b_t(d) = min(f_t(d), sat16(b_t(d_prev) + s)) in the opposite direction
output         out_t(d) = min(b_t(d), thr_t)
sum            S_t = sum over d of out_t(d), exact (23 bits)
norm           n'_t = sat16((S_t · RECIP(L)) >>> 18), RECIP(L) = floor((2^18 + floor(L / 2)) / L)
=============  ==========================================================================================

The outgoing message on edge t is stored raw as out_t(d) with the norm n'_t, and the reader subtracts the
norm. A message sent across an edge that carries zero (an image edge, or a tile edge in a block-based job) is
never stored or read, and its value is undefined. The lower envelope does not depend on the pass order, because every add is of a non-negative slope and
saturates only at the top, so an engine may run alternate updates with the first pass descending. RECIP is a
constant table for L = 16 to 128 (rtl/dgv_recip_rom.sv, generated by rtl/gen/dgv_recip_gen.py).

2.4 Sweeps
----------

Nodes are coloured by (x + y) mod 2 in the coordinates of the whole level. A sweep runs T bipartite
iterations over one tile. Iteration i (1 to T) updates every tile node of colour (i − 1) mod 2, each reading
the messages that its neighbours sent in earlier iterations. T is even, so a sweep is T / 2 full-plane
iterations.

At the start of every sweep each interior edge of the tile holds the initial message in both directions with
a norm of 0 (section 2.6). An edge that crosses the tile border carries zero in a block-based job and at an
image edge. In tile-based and hierarchical jobs it carries the imported message, which keeps one value for
the whole sweep.

The belief of a node is total(d) as formed in its last update of the final sweep of its level, which is
iteration T − 1 for colour 0 and iteration T for colour 1.

2.5 Tiles and outer iterations
------------------------------

A tile at level l is at most H(l) rows by TW(l) columns. H is 64 at levels 0 and 1, 32 at level 2, 16 at
level 3 and 8 at level 4. Level 4 exists only in half-resolution jobs. TW(l) is a descriptor field. Tiles
overlap their neighbours by OV columns and rows, where OV is even and less than half of H(l) and of TW(l) at
every level the job runs.

Along an axis of size S with tile size Z the tile count is 1 when S ≤ Z and ceil((S − OV) / (Z − OV))
otherwise. Tile i starts at i · (Z − OV) and spans min(Z, S − start) nodes, so the last tile is always larger
than OV. The core of a tile is its extent less OV / 2 on each side shared with a neighbour. The cores cover
the level exactly once, and a tile writes outputs only for its core. For example, 116 rows with H = 64 and
OV = 8 give two tiles, rows 0 to 63 and 56 to 115, with cores 0 to 59 and 60 to 115.

After its sweep in every outer iteration but the last of its level, a tile exports, for each side with a
neighbour, the messages sent from the node just outside the neighbour's edge to the neighbour's edge node, as
last sent during the sweep. With OV = 0 the sender is the tile's own edge node. Outer iteration k of a tile
imports the messages that its neighbours exported in iteration k − 1, from the scratch buffer of parity
(k − 1) mod 2, and exports to parity k mod 2. Iteration 1 imports the initial message. Tiles within an
iteration are therefore independent.

The senders of one tile (x0, y0, cols by rows) are listed below. A tile that is not the last along its
axis spans the full tile size, so its east and south neighbours start OV nodes before its end.

=========  ========================================  ================================================
side       sender                                    receiver
=========  ========================================  ================================================
east       (x0 + cols − OV − 1, y)                   (x0 + cols − OV, y)
west       (x0 + OV, y)                              (x0 + OV − 1, y)
south      (x, y0 + rows − OV − 1)                   (x, y0 + rows − OV)
north      (x, y0 + OV)                              (x, y0 + OV − 1)
=========  ========================================  ================================================

A record's position is the receiver's row less y0 on a vertical border and its column less x0 on a
horizontal border. The west import of a tile is the east export of its west neighbour, in the buffer of
border b = tile column − 1 and direction 0, and so on for the other sides.

The three algorithms are defined below.

==============  ====================================================================================
algorithm       definition
==============  ====================================================================================
block-based     one sweep per tile, every tile edge treated as an image edge
tile-based      K(f) outer iterations of the exchange above
hierarchical    N levels (1 to 4) from f + N − 1 down to f, level l running K(l) outer iterations
==============  ====================================================================================

2.6 Seeds
---------

In a hierarchical job every level below the coarsest is seeded from the level above. The coarse level writes
its integer winner d* of every node to a seed map. The initial message on edge p → q of the finer level is
min(s · abs(d − d*(parent(p))), K), with parent(x, y) = (floor(x / 2), floor(y / 2)). It fills the interior
at every sweep of a seeded level and the imported edges at its first outer iteration. At the coarsest level,
and in the other algorithms, the initial message is zero. A tile of a level reads seeds only after every seed
write of the level above has its write response (section 5).

2.7 Selection
-------------

Selection works on the belief B(d) of each core node at the final level, as defined below.

=============  ==========================================================================================
quantity       definition
=============  ==========================================================================================
winner         d* = the lowest d of minimum B(d)
second best    B2 = minimum of B(d) over abs(d − d*) ≥ 2
confidence     conf = min(255, ((B2 − B(d*)) · conf_scale) >> 4)
subpixel       den = B(d* − 1) + B(d* + 1) − 2 B(d*), num = B(d* − 1) − B(d* + 1),
               frac = sign(num) · floor(8 · abs(num) / den), and 0 at d* = 0, d* = L − 1 or den = 0
disparity      16 · d* + frac, 12.4 unsigned
invalid        d* > x · 2^f (x is the node's column at level f): disparity 0xFFFF, confidence 0
seed           d* as an 8-bit integer, written for every core node of a coarse level
=============  ==========================================================================================

Note that abs(num) ≤ den, so abs(frac) ≤ 8. The quotient is formed by a restoring divider with one
quotient bit per pipeline stage.

2.8 Post-filter
---------------

The post-pass runs when the job is at half resolution, has the median enabled, or has a uniqueness threshold
above zero. It reads the raw maps of level f. A pixel whose confidence is below the uniqueness threshold
becomes invalid. With the median enabled the output disparity is the fifth smallest value of the 3x3 window of
the thresholded map, with coordinates clamped to the map and the invalid code 0xFFFF sorting above every valid
value. An invalid centre stays invalid, so a window with five or more invalid pixels gives invalid. The
confidence is the centre's, and 0 for an invalid output.

2.9 Upsampler
-------------

A half-resolution job is brought back to full size by joint bilateral upsampling with the left image as the
guide (the second reference document, Section 3.1). At half resolution the upsampler takes the post-filter's
output. Each full-resolution pixel (X, Y) is formed from the 3x3 window of level-1 pixels around
(X >> 1, Y >> 1), with coordinates clamped to the level-1 map. The window offset (dx, dy) gives the index
k = 3 (dy + 1) + (dx + 1), and the phase is (X and 1) + 2 (Y and 1). The weights and the result are defined
below.

=============  ==========================================================================================
quantity       definition
=============  ==========================================================================================
guide mean     g(x, y) = (G(2x, 2y) + G(2x+1, 2y) + G(2x, 2y+1) + G(2x+1, 2y+1) + 2) >> 2, coordinates clamped
range index    r = min(31, abs(G(X, Y) − g(x, y)) >> 3)
weight         w = spatial_lut(phase, k) · range_lut(r), and 0 for an invalid level-1 pixel
output         0xFFFF when the weight sum is 0, else floor(sum(w · disparity) / sum(w))
confidence     that of the centre level-1 pixel, 0 for an invalid output
=============  ==========================================================================================

The upsampler produces one full-resolution pixel per cycle with a pipelined divider.

Level-1 rows and their guide means are held in four line buffer slots, row j in slot j mod 4. Every slot
has its own write register, and the guide means are registered once more after their adders, so a map group
reaches its slot one cycle after it is taken and a guide mean two cycles after its sum is formed. The window
reads a level-1 row only after its last map and mean writes are in the slot, and row j is written only after
the last read of row j − 4.

3 Units
=======

Every unit connects through SystemVerilog interfaces with modports. Only dgv_top has flat ports. Shared
types, widths and encodings are in rtl/dgv_pkg.sv. The units are listed below.

==================================  ============================  ====================================================
unit                                module                        function
==================================  ============================  ====================================================
register block                      dgv_regs                      AXI4-Lite slave, descriptor checks, queue of four,
                                                                  shadow set, completion records, interrupt, abort
scheduler                           dgv_sched                     levels, outer iterations, tiles, engine assignment,
                                                                  error and abort path
read DMA                            dgv_rdma                      AXI4 AR and R, 16 bursts in flight, a request
                                                                  queue per client, boundary-read hazard hold
write DMA                           dgv_wdma                      AXI4 AW, W and B, writes issued with buffered data
cost channel                        dgv_cost                      pixel buffers, census, Hamming and AD blend
pyramid unit                        dgv_pyramid                   coarse-level 2x2 sums
node-plane store and message array  dgv_np_array, dgv_np_core,    message, norm and cost storage, spinning-message
                                    dgv_np_group, dgv_pe          addressing, zigzag sequencing, 64 buffer-free PEs
                                                                  per engine in eight lane groups (section 4.8)
selection                           dgv_select                    argmin, subpixel fit, confidence, map writes
boundary unit                       dgv_boundary                  per engine: boundary record reads and writes,
                                                                  seed reads, scratch addresses
engine control                      dgv_engine_ctrl               per engine: tile command store, read and write
                                                                  request multiplexers, write-order FIFO,
                                                                  completion counters, descriptor register
engine                              dgv_engine                    one cost channel, pyramid unit, store and message
                                                                  array, selection, boundary unit and engine control
post-filter                         dgv_postfilter                uniqueness threshold and 3x3 median over the raw
                                                                  maps, 4 pixels per cycle
upsampler                           dgv_upsample                  joint bilateral upsampling, 1 pixel per cycle
==================================  ============================  ====================================================

dgv_engine and dgv_top hold interface and unit instances and, at the top, the assignments between the flat
ports and the interfaces. Their only logic is one reset register (dgv_reset_stage) in front of the rst_n
port of each unit, so every other cell of the design lies in one of the units above. dgv_top holds the
registers of the register block, the scheduler, both DMAs, the post-filter and the upsampler, and each
engine those of its own six units. The block's rst_n loads only these 18 registers and is timed like any
other input, and every unit's rst_n comes from a register beside it, as the unit's own layout assumes for
each input. Every unit therefore enters and leaves reset one cycle after the block's rst_n, and all in the
same cycle (Interface, section 3). The reset registers have no reset of their own, because the first edge
loads rst_n into them. Where section 4 counts cycles from rst_n, it means the unit's own rst_n. The store
passes its reset on to its lane groups and the north copy through reset chains of its own (section 4.8.1).

RAMs sit behind dgv_ram_1r1w and dgv_ram_1rw, which map arrays above 4096 bits onto the ASAP7 fakeram and
fakeregfile macros and keep smaller arrays in flops. dgv_ram_1r1w has a write mask of MaskWidth bits (1 by
default), each of which enables one field of Width / MaskWidth bits. It drives the per-bit wmask_in pins of
the fakeregfile macros, and the flop arrays honour it too. Width must be a multiple of MaskWidth. The message
banks use one mask bit per 16-bit slot, and every other instance ties its single mask bit high. The read_data
output is defined only in the cycle after a read (en high and write_en low for dgv_ram_1rw, read_en high for
dgv_ram_1r1w), because the flop and macro mappings differ in later cycles. A read of dgv_ram_1r1w in the cycle
of a write to the same address returns the old word.

4 Engine
========

4.1 Window and schedule
-----------------------

PE r always works on local row r of the tile. A step advances the front F by one column pair. Within a step
the iteration levels run from the front backwards, and level t updates the nodes of colour (t − 1) mod 2 in
columns F − t and F − t + 1, which form a zigzag of one node per row. Level t of a step depends on level
t − 1 of the same step, so zigzags run one after another. The sequencer issues only zigzags that hold tile
nodes, so filling and draining the window costs no PE time. A zigzag at a tile edge that holds one column
leaves half of the PEs idle.

Every level-1 read is the first access of its slot in the sweep, so level-1 reads return the initial message
and the store needs no clearing between sweeps.

Each zigzag carries to selection the column of its left node (x_left = F − t, modulo 4096, so a zigzag that
holds only column 0 has x_left = 4095), the first row, and two flags per lane: the column of the lane's node
(x_left or x_left + 1) and final_node. final_node is set only on the last update of a core node in a tile
that writes outputs.

The cost channel and the pyramid unit deliver costs to the store in a fixed order: column pairs from the
tile's first column, each pair row by row, and each row in groups of eight disparities in ascending order.
Each beat carries the level column of the pair and the tile-local row.

4.2 Spinning messages and banks
-------------------------------

With spinning messages each edge of the plane has one slot, which holds the latest message on that edge in
whichever direction it was sent (the first reference document, Sections III-B and III-C). The slot of every
edge sits at the position of its colour-0 node. A colour-0 node reads its four slots at its own position
(centralized phase) and a colour-1 node reads one slot at each of its four neighbours (distributed phase).
An update writes each outgoing message into the slot that it read on that edge, first the first-pass values
and then the final ones, so a slot is overwritten only by its own reader. During a step the front writes new
slots before the back has read its last ones, so the live window is T + 2 columns.

The message banks are split by row and by the parity of floor(x / 2) of the position. The two horizontal
neighbours of a colour-1 node then fall in different banks, and each bank serves at most one word (the four
slots of one position at one disparity) per cycle in either phase. In the distributed phase three PEs write
different slots of one word in the same cycle, and one PE writes a single slot of another word. Every bank
write carries a mask with one bit per slot, and the slots outside it keep their content, so no slot is read
back for a merge. The masks depend only on the zigzag and are registered in the cycle before its first
write-back. Each bank needs a read and a write every cycle.

Every parity bank holds 256 four-slot words of 16-bit messages, 2 Mbit per engine. Three live column pairs
split two to one between the two parity banks, and the fuller bank alternates at every step. At L = 128 and
T = 4 the fuller bank needs two positions of 128 words. A bank of 192 words, which the total of 2H(T + 2)L
messages suggests, would overflow there.

The cost store holds T + 3 columns, because the cost channel writes the next column pair while the back still
reads. Each row pair has one RAM of 128 words, a ring of 64 words for each of its two rows. A word holds eight
disparities of both columns of a pair as full 16-bit costs (256 bits), so every bit of a row's cost stays in
its own row's RAM at every level. A RAM maps onto four register files of 128 words of 64 bits, which is 16 per
lane group and 128 per engine. A second RAM for the upper six bits would take five register files per row
pair.

The store's core accepts the cost beats, keeps the ring accounting and registers each beat as one store word
with its row and ring address. These registers take the port in every cycle and write_valid marks the cycles
that hold a beat, so the port's handshake drives no enable of the 256-bit word. Every lane group (dgv_np_group_cost, 8 rows from first_row) writes the words of
its own rows and reads its lanes' costs from its own RAMs, so no cost read leaves a group. The even row of a
pair fetches a cycle before the odd row, with the address of its own column parity. The ports of the group
part are listed below, with stages in group time (section 4.8.1). Every input may arrive any number of cycles
late as long as all of them arrive equally late.

==============================================  ====  =======  ======  ===========================================
port                                            dir   bits     stage   content
==============================================  ====  =======  ======  ===========================================
first_row                                       in    6        any     first row of the group, a constant
tile_rows, tile_parity                          in    7, 1     tile    rows and column parity of the tile
write_valid, write_row, write_ring, write_word  in    266      any     one store word, written in the cycle in
                                                                       which it arrives
fetch_a, fetch_b                                in    2        S0, S1  reads of the even and the odd row for a
                                                                       group of eight disparities (the first
                                                                       group of a zigzag two cycles earlier)
fetch_addr                                      in    7        S0, S1  word address of each read
col_half                                        in    2        S1, S2  column half of each column parity, held
                                                                       for the zigzag
beat_s2, beat_s3                                in    19 each  S2, S3  entry of the even and the odd row (d)
lane_cost                                       out   128      S5      cost of each lane, from a register
==============================================  ====  =======  ======  ===========================================

The group checker (dgv_np_group_cost_checker) asserts that every RAM write carries a beat of the group's own
rows and compares every lane's cost with a model that reads the lane's own row from a shadow of the group's
writes.

4.3 Processing element
----------------------

A PE reads four raw messages, their norms and the data cost, and forms total(d) and h_t(d) in a short
pipeline. The first-pass recursion min(h, previous + s) shares one adder and comparator per edge with the
second pass and closes in one cycle. The truncation is applied outside the loop on the second pass, which
also accumulates the message sums. The norm is formed after the last disparity by a multiply with the
reciprocal of L, split into three partial products in one stage and added in the next. The sum drives the
norm outputs without a register, about 1.5 ns into the cycle of norm_valid, so the store registers the norms
before it uses them. The first-pass values are written back to the message slots and read back for the second
pass, so the PE holds no L-deep buffer. The store's read of a value written a few cycles earlier would be
stale, so the PE uses its own copies for the first few second-pass beats.

The next zigzag reads the norms that this one forms, so the zigzag period must be held to 2L + 6 cycles or
less. It is 2L + 5. The PE takes a zigzag's norms with its first beat, and the store forms them without a
register from its capture register, its norm ring and the imported norms. The source of each lane's norm on
every edge is decoded at stage 4 of the store's beat pipeline, a cycle before the first beat, and held in a
register of that lane. The PE's norm input is therefore one gate from registers, and no tile or zigzag field
fans out across the lanes on the way to its subtractor. The edge_zero flags of the PE beat are decoded at the
same stage from the same rule, which takes an edge of a lane as inner when the node across it lies in the
tile. The store alternates the pass direction at every zigzag, so that the first values a zigzag reads were
written longest ago.

4.4 Costs
---------

For a level-l tile a cost channel covers up to 128 level-0 rows (H(l) · 2^l). It walks the new level-0
columns of each column pair row by row and evaluates 8 disparities per cycle for each new column (2 columns at
level 0, 4 at level 1, 8 at level 2). A row of c new columns needs L + c − 1 right-image census codes, so 16
codes are formed per cycle from a pixel window buffer. The pixel buffers hold rows in chunks of at least 64
bytes, so image reads are bursts of four beats or more. The pyramid unit accumulates the 2x2 sums and
writes level-l costs into the cost store ahead of the front.

Each channel's pixel buffers have eight row banks, so all seven census rows are read in one cycle, and each
row keeps a ring of 64-byte column chunks (seven for the right image, three for the left), 0.7 Mbit and 96
macros per channel. The 5x5 and 7x7 codes are formed in the bit positions of the 9x7 window with the outer
bits cleared. Their Hamming distances equal those of the packed codes of section 2.1.

Window pixels outside the frame are clamped to its edge columns (section 2.1). A row bank returns a 32-byte
block in which column 0 is always byte 0 and column W0 − 1 is byte (W0 − 1) mod 32, so the window stage reads
both edge pixels of every window row without the rotation and registers them with the window positions that
take them. The census stage then picks each pixel from three registered values ahead of its comparators.

A tile command is prepared while the tile before it is walked. Its shape is registered first and its chunk
ranges a cycle later, and the row offset of its first buffer row is then formed by a shift-and-add multiply
of one multiplier bit per cycle, before the image bases are added in two 20-bit halves. Each fill unit steps
its read address by the image stride once per buffer row and can request a row in every cycle. The multiply
and the stride step keep their sums in two halves, and the carry out of the low half enters the high half
at the next step, so neither carries through more than 20 bits in a cycle. A fill unit allocates a group from
the run of free slots ahead of its ring position, and its group and row registers load whenever no group is
open, so the allocation decision drives only the ring state.

4.5 Selection
-------------

Selection keeps a streaming argmin per lane that finds the winner, the second best over abs(d − d*) ≥ 2 and
the two neighbours of the winner in either pass direction. Finished nodes are queued and processed one per
cycle by the pipelined divider. Nodes finish two columns at a time, so results are gathered in a
double-buffered transpose store and written as row chunks with byte strobes.

Every belief beat of a zigzag carries the zigzag fields (info on dgv_belief_if) of its first beat.
dgv_np_array_checker asserts it (a_belief_info_held).

Beliefs are never held back, so a queue slot must be free whenever the beliefs of a zigzag with final nodes
end. The queue has four slots, and selection lends each one to the store's sequencer as a credit on
dgv_belief_if. The sequencer launches a zigzag whose final_node flags are not all clear only while it holds a
credit, and takes one at the launch. Selection pulses credit for one cycle each time a slot has handed out
its last node. A write port that takes few requests therefore stretches the zigzag period, and no node
result is lost.

The pending lanes of the head slot are held in a register of their own, with a flag that is set when one lane
is left. In each cycle in which a slot is queued and fewer than four nodes are being read or wait in the node
FIFO, the lowest pending lane is picked and cleared, and the flag, not the search, decides whether the read
pointer moves and a credit is returned. The pick therefore depends on registers only, and the 64-lane search
never reaches the read pointer or the credit in the same cycle. A slot that becomes the head loads its lanes
from the slot array, or from the snapshot itself when the snapshot is written in that cycle. The lane results
of the head slot are read in every cycle, and a node takes the data read in its pick's cycle. A node's result
reaches the transpose store six cycles after the node is taken from the node FIFO (one stage for the parabola
terms and the confidence margin, four quotient stages and the output register). A buffer's row addresses take
the chunk offset in the cycle after its first claim, and the writer steps them by the stride in two 20-bit
halves. The carry out of the low half is registered and enters the high half when the address is next used, so
no carry runs through more than 20 bits in a cycle.

A row is final when it lies in the tile and between the tile's first and last core rows, and the tile writes
outputs. At stage 4 the sequencer sets final_node for a lane whose row is final, whose column is a core column
of the zigzag and whose level is a final level. The same row rule, ORed over the rows of each column parity,
is registered a cycle after the tile is taken and before its first launch. A zigzag needs a credit when it is
at a final level and one of its core columns has a parity that holds a final row, which is exactly when one of
its final_node flags will be set. An assertion in the selection checker flags a full queue at the end of such
a zigzag, and one in the sequencer's checker flags a credit returned that was never lent. A flush empties the
slots and gives every credit back to the sequencer.

A credit is out from the launch of its zigzag until the last of its nodes leaves the queue. That spans the
L first-pass beats, the pipeline of the store, the PEs and the trackers, and one cycle per final node, at
most 64. The levels T − 1 and T carry final nodes, so at T = 4 every second zigzag does, and at L = 16 a slot
of 64 nodes drains in 64 cycles against a zigzag period of 37. With four credits and a write port that takes
every request and beat, every zigzag of that case keeps the period of 2L + 5 (make test SUITE=engine
TEST=engine_t4_l16). With a port that takes 10 % of them the longest period grows to about 1200 cycles and
every node still arrives bit-exact (engine_slow_writes and select_writes_10pc).

The address of a tile's first output row comes from a layout block that the scheduler also uses for the base
of the raw maps. It places the scratch regions of a job with one shift-and-add multiplier and one restoring
divider, each taking a bit per cycle, and keeps the offsets until a tile comes with other job fields, so only
the first tile of a job waits for them. The level terms that feed the multiplier and the divider (level size,
tile size and tile height shift) are registered from the level, and the sequence waits one cycle after every
change of level for them. The row address is the sum of the map base (for a scratch map, the scratch base and
the map's offset) and the row offset, added in two 20-bit halves over two cycles.

4.6 Boundary exchange and seeds
-------------------------------

The boundary unit of an engine takes the same tile commands as the store and moves boundary records and seeds
between the scratch area and the store through dgv_bnd_if. Its reads and the cost channel's share the
engine's read DMA client, and its writes and selection's share the write client. Each of its four parts
(west and east records, north and south records, seeds and exports) starts a tile only after the tile's
release (section 5). A tile is done only when every export write of the tile has its write response.

A tile can be up to 2048 columns wide, so the store holds no whole tile border. The west and east records
of a tile, at most 64 each, are held for the whole sweep. North and south records, and the parent seeds, are
streamed in column order ahead of the front and dropped once the back has passed their column. Exports are
captured at each sender's last update and streamed out as their records complete. An import side whose
source is SideInit carries the initial message, which the store forms itself from the sender's parent seed,
and reads nothing. The scheduler gives SideInit to every side with a neighbour at the first outer iteration,
seeded or not, SideImport to those sides at later iterations, and SideZero to image edges and to every side
of a block-based tile.

Every stream of dgv_bnd_if is a valid-ready stream, as are the other streams between units, and a beat is
taken in a cycle in which valid and ready are both high. Once the store asserts exp_valid, it keeps
exp_valid high and exp_side, exp_pos, exp_beat, exp_data and exp_last unchanged until the boundary unit takes
the beat. A flush withdraws every export beat not yet taken, so exp_valid is low in the cycle after the
tile interface's flush, and it is low in the cycle after any cycle in which rst_n is low. The store's checker
asserts all three rules (a_export_hold, a_export_flush and a_export_reset in dgv_nodeplane_checker).

Every export beat of a tile leaves the store before the first export beat of the next tile on the same
engine, because the boundary unit addresses the beats from the tile commands in order. A zigzag at a final
level of a tile that exports waits while beats of an earlier tile are unsent.

The scratch regions of a job are placed once, from the job fields, and kept until a tile comes with other
fields. The eight side addresses of each tile (the four imports, then the four exports) are then formed by
a pipeline of five stages, one side per cycle, from the record position given in section 6.3 of the
interface specification. Stage 1 picks the border, the tile along it and the region base. Stage 2 forms the
record index and stage 3 multiplies it by the record length as two partial products. Stages 4 and 5 add the
region base and both partial products, the low 20 bits at stage 4 and the high 20 bits with the registered
carry at stage 5, to keep every carry chain of the pipeline within 20 bits. The unit is ready in the cycle
in which the last export address is registered.

The boundary unit reads west and east records and north and south records into two rings of 128 beats, and
issues a read only when its ring has room for every beat. It reads the seed window in 16-byte row chunks into
a two-slot chunk RAM and gathers each parent column from it, one parent row per cycle. Exports are staged
per side in a RAM of 128 words, 32 beats per side, because the store sends north and south records
alternately. A side's burst grows until it holds 16 beats, reaches a 4 KB boundary or ends the side, so a
burst is shorter than four beats only at the end of a side or of a page. The boundary suite (make test
SUITE=boundary) checks this rule on every export burst. These take seven macros of 128 words of 128 bits per engine.

The boundary storage of the store is listed below. It adds about 638 Kbit in 88 macros per engine.

=====================  ==================================================================================
storage                organisation
=====================  ==================================================================================
west and east records  one RAM of 128 words of 128 bits per row pair in its lane group (8 macros per group,
                       64 per engine), imports in one half and exports in the other; the next tile's west
                       records are taken once the sweep has left column 0
north and south        import rings of 256 beats per side in the core, filled ahead of the front and freed
records                behind the back, and export slots for 8 columns per side
border copies          the first-pass values of the border edges, 128 values of 16 bits for each edge in
                       flops, a south copy in every lane group and one north copy above group 0
seed window            32 parent columns of up to 34 parent seeds in the core, and a spare and an active set
                       of 18 parent terms in each lane group
=====================  ==================================================================================

The west and east records of a lane group are held in dgv_np_group_records beside its rows. The core part
(dgv_np_vimp) takes the import beats, keeps the side state and the launch gate, chooses between export and
import writes, and sends every group the write selects and address, the import beat, the sweep's read
address and the drain requests. Each group registers the write controls, the import data and the read
address once at its edge, because one net to all 64 macros misses the clock at the slow corner. These
registers carry the keep attribute, so synthesis does not merge the copies of different groups. A group
also keeps the import norms of its rows, gathers the export values and norms of its own senders and forms
the import value of each row pair at S4. An import beat is written in the cycle after the store takes it,
and the store refuses an import beat in the cycle before an export beat is written. The first read of an
import comes several cycles after its side is marked loaded, so the write lands in time. Once the sweep has
left column 0, the core also takes the west records of the accepted next tile. That tile starts with its
west side loaded when their last beat was taken before its promotion or in the promotion cycle itself, so
the boundary unit, which sends every record once, is never asked for them again. A group returns a
drain word and norm of zero unless the drained row is one of its own, and the core ORs the groups' words and
inserts the norm and the zero padding of the record's last value beat. The ports of the group part are listed
below, with stages in group time (section 4.8.1). Ports of the import stream and of the export drain follow
those streams and are marked with their names instead of a stage.

================================================  ====  ===========  =======  ================================
port                                              dir   bits         stage    content
================================================  ====  ===========  =======  ================================
first_row                                         in    6            any      first row of the group, a
                                                                              constant
import_write, import_norm, import_side,           in    1, 1, 1, 6,  import   import beat taken by the core,
import_row, import_lane, import_data                    3, 128                written in the next cycle, or
                                                                              its norm, kept per row
write_west, write_east, write_addr                in    1, 1, 7      W, W+1   export beat written in the next
                                                                              cycle, west before east
capture_beat, capture_lane, capture_row_bit       in    1, 3, 2      W        second-pass write-back beat and
                                                                              the sender row bit of each side
out_msg                                           in    512          W        write-back of the group's lanes
norm_sends, norm_row_bit                          in    2, 2         W        sides and sender row bits of
                                                                              the zigzag's norms, held from
                                                                              its last write-back beat
norm_valid, out_norm                              in    1, 512       N        norms of the group's lanes
read_next, read_addr_next, beat_s2                in    1, 7, 19     S2       sweep read of the import
                                                                              records and its value (d)
pair_value                                        out   64           S4       import value of each row pair
side_norm                                         out   256          import   import norm of each row and
                                                                              side, from registers
drain_grant, drain_side, drain_row, drain_beat    in    1, 1, 6, 5   drain    read of an export record beat
drain_word, drain_norm                            out   128, 16      drain+1  record beat and sender norm
================================================  ====  ===========  =======  ================================

A group returns its drain word through its exit register and its return chain, so the word reaches the core
2 · ChainHops + 3 cycles after the grant. The word shares the group's exit bus with the beliefs, and the core
grants no drain read whose word would leave with a belief (section 4.8.1). The export stream (dgv_np_export) issues a read only while its
output buffer of 2 · ChainHops + 4 beats has room for it and for every read in flight, and it delays the north
and south words by the same number of cycles, so the beats of both kinds leave in the order of their reads.

The edge between a border lane and the row outside has no bank slot, so its first-pass values are copied at
W of every first-pass beat and read back at S3 of the second-pass beat of the same disparity. The copy is kept
in the group that holds the edge row, because a copy in the core would come back 2 · ChainHops + 2 cycles late
and the south edge row would read the values of the previous zigzag. The tile's last row can be in any
group, so every group keeps a south copy and writes it while it holds that row. Every group also holds a north
copy, so that all groups are one netlist, and only the group of row 0 writes it and reads it out. At S4 the group takes the core's ring value in the first pass and its own copy in the second.

In a seeded tile the store forms the initial message min(s · abs(d − seed), K) with a norm of 0 for every
level-1 read and every SideInit edge, from the parent seed of the sending node. The seed window spans the
parent columns and rows of the tile and of its outside neighbours, at most NumPe / 2 + 2 parent rows. It
holds s · seed for every parent, so the message is min(abs(s · d − s · seed), K).

The window stays in the core, and each lane group forms the initial messages of its own rows from parent
terms that the core sends one zigzag ahead. The core reads the three parent columns of the planned zigzag,
the parents of columns F − t − 1 to F − t + 2, one a cycle. It starts once the window holds the parent column
of the zigzag's east senders and the zigzag before has passed stage 2 of the beat pipeline (S2). With each
column every group receives the six parent terms that the senders of its rows need. The group of rows 8k to
8k + 7 takes window entries 4k to 4k + 5, or 4k − 1 to 4k + 4 in a tile at the top of the level. Entry −1 is
sent as zero, and the row above the level gets a zero message. The zigzag launches once its last column is
read, so a zigzag that waits for the window, such as the first of a seeded tile, launches four cycles after
the window is ready.

A group keeps the terms in a spare set and moves them into its active set when the zigzag's first beat is at
S2, and they stay there until the next zigzag's first beat. The group forms s · d at S3, registers
min(abs(s · d − s · seed), K) for each of its 18 terms at S4 and selects the four messages of every lane from
them. The ramp s · d is formed in the group from slope and d, which its PEs take anyway, because sending it
would cost 15 more pins. In group time the last term of a zigzag arrives at least three cycles before its
first beat reaches S2, and the first term at least five cycles after the first beat of the zigzag before.
Both margins hold for any hop count, because the terms and the beats pass the same chain. The checker
dgv_np_group_seed_checker asserts that a seeded zigzag's first beat finds all three columns in the spare set
(a_terms_arrived) and that the active terms do not change while the first-pass beats of a seeded zigzag are
at S3 or S4 (a_terms_stable).

The ports of dgv_np_group_seed (parameter Rows) are listed below for Rows = 8. Every input may
arrive ChainHops + 1 cycles late, as long as all of them do.

====================================  ===  =====  ======  ====================================================
port                                  dir  bits   stage   content
====================================  ===  =====  ======  ====================================================
first_row                             in   6      any     first row of the group, a constant
slope, trunc, parity                  in   24     tile    tile constants shared with the PEs and lanes
seeded, y0_odd, top                   in   3      tile    seeded tile, y0 odd, y0 at row 0 of the level
term_valid, term_column               in   3      stream  a parent column of the next zigzag, 0 to 2
term_left_odd                         in   1      stream  x0 + F − t odd for the next zigzag
terms                                 in   90     stream  six 15-bit terms s · seed, from the group's first
                                                          parent row
beat_s2                               in   17     S2      the beat, of which valid, first and d are used
init_msg                              out  512    S4      initial message of each lane's four edges
====================================  ===  =====  ======  ====================================================

Seeds take 97 signal pins of each group for themselves (the terms and their four control bits, seeded, y0_odd
and top) and use 33 that the group takes for its PEs and lanes (slope, trunc, parity and the beat's valid,
first and d).

4.7 Engine control
------------------

The engine control (dgv_engine_ctrl) sits between the engine's tile port and its units. Each tile command is
written once into a command store of two entries, and each of the five units (cost channel, pyramid unit,
store, selection and boundary unit) reads the store through a read pointer of its own. The entries between a
unit's read pointer and the write pointer form that unit's command queue. A unit advances its pointer when it
takes a command, so the cost channel and the pyramid unit can prepare the next tile while the store and
selection finish the current one, and a unit can be up to two commands ahead of the slowest. A command is
accepted only while the store has a free entry, that is while the slowest unit's pointer is less than two
entries behind the write pointer. Only the boundary unit receives the tile's release.

The read requests of the cost channel and the boundary unit, and the write requests of selection and the
boundary unit, are merged by two request multiplexers (dgv_request_mux). Ties go to the client not taken
last, and the top tag bit names the client (1 for the boundary unit). Read data and write responses are
routed back by that bit. A write-order FIFO of four entries records the client of every write request taken,
and the data channel serves the head client until the last beat of its request. The multiplexer holds
further write requests while the FIFO is full.

A tile is done when the store has finished its sweep, selection has a write response for every map write and
the boundary unit one for every export write. Each of the three reports its tiles in command order, and a
counter per unit pairs them. The store's update count of each tile is held in a FIFO of two entries until
the tile is done. The engine is idle when every unit is idle, every queue is empty and no done is pending.
A flush returns the write pointer and every read pointer to the first entry, which empties the store, and
clears the multiplexers, the write-order FIFO and the counters.

The job descriptor is registered once in the engine control, and every unit reads the registered copy,
which keeps the register block's shadow set off the units' paths. The copy is one cycle behind the shadow
set, which is safe because the shadow set changes only between jobs. It is loaded only after the scheduler
has reported the previous job done, which the scheduler does only once both engines are idle, and it then
stays unchanged until the new job is done. The registered copy holds the new descriptor from the second
cycle in which the shadow set holds it. The first command of the job reaches the engine no earlier than the
fifth such cycle (one cycle for the start, two for the level set-up and one in the scheduler's command
register) and a unit one cycle later. Units that copy job fields every cycle while idle (the cost channel's
job register and selection's divider constants) therefore hold the new job's values before its first
command.

The checker dgv_engine_ctrl_checker keeps its own record of the entries that each unit has still to read,
set when an entry is written and cleared when that unit takes it. Its assertions are listed below.

=================  =========================================================================================
assertion          rule
=================  =========================================================================================
a_desc_current     The registered and the incoming descriptors are equal in every cycle in which the engine
                   is offered a command, a queue holds one or a unit is not idle.
a_read_written     A unit is offered only an entry that was written and that it has not yet taken.
a_write_free       A command is never written into an entry that some unit has still to take.
a_ahead_bound      The write pointer is at most two entries ahead of every read pointer.
a_ahead_owed       The distance from each read pointer to the write pointer equals the number of entries
                   that unit has still to take.
a_flush_empties    In the cycle after a flush every read pointer equals the write pointer.
a_flush_quiet      No command is offered to a unit or taken from the scheduler during a flush.
a_flush_done       No tile completion is pending in the cycle after a flush.
a_flush_no_done    No done is reported to the scheduler during a flush.
=================  =========================================================================================

4.8 Lane groups
---------------

The store and the message array of an engine form one unit, dgv_np_array. It holds a core (dgv_np_core), a
column of NumGroups lane groups (dgv_np_group) of GroupRows = 8 consecutive rows each, NumPe / GroupRows = 8
per engine, and the first-pass copy of the north border edge (dgv_np_north_copy) at the top of the column. A
group contains the PEs of its rows and the storage and logic that serve those rows alone. The
core contains what serves the tile as a whole and the unit's interfaces (dgv_tile_if, dgv_cost_if,
dgv_bnd_if, and dgv_belief_if through its array modport). The split is listed below.

=====================  ==================================================================================
part                   contents
=====================  ==================================================================================
core                   sequencer and zigzag planner, cost row-to-word buffer and ring accounting, north and
                       south import and export rings by column, west and east record control, seed window,
                       export drain, reciprocal table, one chain per group, the merge of the groups' outputs
lane group             PEs (dgv_pe) and their beat decode, message banks, cost RAMs, west and east record
                       RAMs, seed expansion, norm capture register and norm ring, first-pass copy of the
                       south border edge, lane read and write multiplexers, lane message registers, outer
                       value and norm selects
north copy             first-pass copy of the north border edge on the north edge of group 0, with a beat
                       chain and a reset chain of its own (section 4.8.5)
=====================  ==================================================================================

The cost RAMs (dgv_np_group_cost), the west and east record RAMs (dgv_np_group_records) and the seed
expansion (dgv_np_group_seed) are group-side modules with the parameter Rows and the input first_row, and
every group holds one of each. Their ports and stages are given in sections 4.4 and 4.6.

The eight groups of an engine are one netlist, so that one group layout can be placed eight times. A group
takes its index in the column as an input port (group_index), which dgv_np_array ties to a constant at each
instance, and forms its first row from it. Every row compare of the group and its parts uses that row. The
north border copy, which only group 0 needs, stands outside the column, so no group holds a part that serves
one group alone. Against groups built for their own first row, the port costs the compares on it. The
figures below come from synthesis of the group alone (make synth TOP=dgv_np_group
FILELIST=dv/unit/nodeplane/np_group.f), the earlier ones with the first row as a parameter or with the north
copy in every group.

=======================================================  ==========  ==========  ==========
group                                                    cells       registers   area, µm²
=======================================================  ==========  ==========  ==========
row 0, first row as a parameter                          102,024     19,300      30,617
rows 8 on, first row as a parameter                      94,904      17,202      29,523
every group, index as a port, north copy in every group  102,854     19,304      30,671
every group, index as a port                             95,596      17,240      29,560
=======================================================  ==========  ==========  ==========

With the north copy in every group, an engine held 56,480 more cells and 14,718 more registers in its
groups (8,095 µm²) than with groups built for their own first row, most of them the seven north copies of
2,048 flops that only group 0 used. The north copy as a unit of its own has 7,636 cells and 2,128 registers
(1,121 µm², make synth TOP=dgv_np_north_copy FILELIST=dv/unit/nodeplane/nodeplane_rtl.f). The eight groups
and the copy of an engine hold 6,052 more cells and 334 more registers (324 µm²) than groups built for their
own first row, and 50,428 fewer cells and 14,384 fewer registers (7,766 µm²) than eight groups that each
hold a north copy.

4.8.1 Chain and group time
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every stream from the core to a group passes ChainHops registers of that group's own chain (dgv_np_chain)
and is registered once more at the group's edge. A group therefore sees every stream
exactly ChainHops + 1 cycles after the core issued it, and all groups see it in the same cycle. The reset
of a group comes from a chain of ChainHops registers of its own, placed beside the streams, so the group's
rst_n comes from a register at its edge and no reset path runs from the unit's port to a group without a
register. Every register of the reset chain is cleared while the unit's rst_n is low and then takes a one,
so a group enters reset one cycle after the core does and leaves it ChainHops cycles after the core. The
stream chains and the return chains are not reset (section 4.8.4). Inside a group
every stream keeps the stage at which the core sent it, so the group runs the core's pipeline ChainHops + 1
cycles late and no bookkeeping of the core changes. ChainHops is a parameter of dgv_np_array, dgv_engine and
dgv_top, from 1 to 16 (2 by default, DefaultChainHops in dgv_np_pkg). The upper limit keeps the round trip
below the shortest zigzag (section 4.8.4).

The paths from the unit's ports into the core are kept short, because the core stands at the end of a long
column. The cost write registers take the port in every cycle (section 4.2), and the north and south import
forms the ring room of both sides before horiz_side picks one and counts the written beats of each side with
an enable of its own. Both keep every transfer in its cycle, so the port timing and the zigzag period of
2L + 5 do not depend on them.

Outputs of a group leave through a register at its exit, pass ChainHops registers of the return chain and
reach the core ChainHops + 1 cycles after the group formed them. The core merges them in a registered stage
where they need logic (the idle bits), and concatenates or ORs them where they do not (beliefs, the sender
values and the drain word, which only one group returns as non-zero). The north and south export capture uses
copies of the core's beat and zigzag fields delayed by the round trip, 2 · ChainHops + 2 cycles. The west and
east record control runs in core time and takes the norm point N from its own copy of the beat, because its
commands reach the group's record RAMs through the chain like every other stream.

The beliefs and the drain words share one exit bus of 128 bits per group. The drain word of a grant leaves
the exit in the same cycle as the belief of the beat that was presented (S5) one cycle before the grant, so
the core grants no drain in the cycle after a first-pass beat was presented. The drain therefore takes the
cycles of the second pass and those between zigzags and between tiles. The beliefs' beat
fields (valid, first, last, descending and d) are not returned by the groups. The core forms them from its
own beat as the lanes do and delays them by 2 · ChainHops + 4 cycles, the time in which a belief reaches it.
The array checker asserts that no group has a drain word and a belief for the same exit cycle
(a_exit_shared), and that the core's beat fields equal those of the lanes of group 0 taken through the exit
register and the return chain (a_belief_flags, a_belief_d, a_belief_descending).

The stages of a beat are numbered from the beat generator, as in the sequencer. They are listed below, each
in the time of the part that uses it.

=============  =====  ==============================================================================
stage          cycle  use
=============  =====  ==============================================================================
S0             0      beat generator in the core
S1             1      north and south norm read, seed gather
S2             2      bank read addresses and import read addresses
S3             3      bank reads
S4             4      lane messages, outer values and norms, norm selects, edge_zero and lane_valid
S5             5      beat presented to the PEs, cost of the beat
W              8      message write-back (S5 + PeMsgLatency)
N              10     norms of the last beat (S5 + PeNormLatency), registered in the capture register
=============  =====  ==============================================================================

The delay lines of the sequencer, the core and the groups (the write-back beat, the norm sample point, the
norm point N, and the beat, first-beat and belief fields of the returning results) are instances of
dgv_np_delay, a line with a tap at every register in which only the upper bits, the valid and flag bits, are
reset. The beat stages of the sequencer (S1 to S5) and of a group (S3 to S5) are built from one module,
dgv_np_stage_line, which holds the beats in a dgv_np_delay line with the valid bit reset and adds the zigzag
fields, which each stage takes with the zigzag's first beat.

The core and the groups use one beat type (np_beat_t: valid, first, last, second, descending and d), which
the control word carries as it is. The beat's index within its pass is counted by the sequencer alone. It
keeps the index in a delay line of its own beside the beat stages, and the core takes the index of the
presented beat from it to mark the last belief of the first pass.

Signals that only the checkers read stay inside the module that forms them and are not ports: the bank
ports of dgv_np_msgmem and the RAM write ports of dgv_np_group_cost. dgv_np_lanes keeps its write-back and
belief fields as ports for its own testbench, and a group leaves them unread, because the checkers read them
inside the lanes. These, the norm flags that every group returns for the store checker, the outer north edge
output of the top group, of which the north copy takes only the message, and the outer south edge output of
the bottom group each have a waiver of their own, with the reason, in rtl/lint_waivers.vlt.

4.8.2 Group ports
~~~~~~~~~~~~~~~~~

The ports of dgv_np_group are given below with the stage at which each one is valid in group time. Widths are
for Rows = 8. The group has 1,303 signal pins besides clk and rst_n, 933 inputs and 370 outputs, counted on
the ports of the netlist of make synth TOP=dgv_np_group FILELIST=dv/unit/nodeplane/np_group.f. Ports named in
the lower part of the table connect a group with the groups above and below it. No input of a group comes
straight from a port of the unit. Its rst_n and every stream come from the last register of a chain,
group_index is a constant, and the ports between groups come from the neighbouring group or, at the north edge
of group 0, from the north copy (section 4.8.5). The west and east
import beat (import_data) and its side and row in the control word are port signals of dgv_bnd_if, which
reach the group through the chain like every other stream.

=====================  ====  =====  ======  =====================================================================
port                   dir   bits   stage   content
=====================  ====  =====  ======  =====================================================================
group_index            in    3      any     index of the group in the column, tied to a constant by the unit
control                in    232    S2      beat (np_beat_t), the zigzag's bank, edge and norm fields, tile
                                            constants with the reciprocal of L, norm prefetch plan and launch,
                                            and the controls of the cost, record and seed parts at the stages
                                            of sections 4.4 and 4.6
cost_word              in    256    any     store word of the cost write stream
import_data            in    128    import  beat of a west or east import record
terms                  in    90     stream  six parent terms of the group's rows
horiz_value            in    32     S4      north and south import value
horiz_norm             in    32     S4      north and south import norm
sender_msg             out   32     W       write-back of the north and south sender rows
sender_norm            out   32     N       norms of the north and south sender rows
result_norm_valid      out   1      N       the sender norms are valid
drain_norm             out   16     drain   norm of the drained row
exit_word              out   128    S5+2,   belief of every lane on a first-pass beat, or the export record
                                    drain   beat of a west or east row after a drain grant
idle                   out   1      any     no beat, write-back, norm or ring write in flight
north_in, south_in     in    80     S4, W   bank output (south or north slot of both banks), PE output and
                                            norm capture of the row across the group edge, and the norm ring
                                            entry of its row pair
north_out, south_out   out   80     S4, W   the same fields of this group's edge rows
=====================  ====  =====  ======  =====================================================================

Every output leaves through the group's exit register, so sender_msg leaves the group one cycle after W, and
a drain word two cycles after the drain grant in group time. The ports between groups are one-cycle paths
from the bank outputs, the PE output registers, the norm capture register and the prefetched ring entry, with
no register of their own. The edge rows of a group therefore see the same latency as its inner rows, and the
zigzag period stays 2L + 5. Group 0 takes the first bank slot of north_in as the second-pass value of its top
lane's north edge, which lies on the tile's border. An inner group forms the same value from that slot, but
none of its lanes has a border edge to the north, so no lane reads it. The cost store word, the import beat and the exit bus take 512 of the pins, and
the group is 97 pins below the upper end of the specification's budget of about 1,000 to 1,400 signal pins.
Synthesis of the group gives the figures below (make synth TOP=dgv_np_group
FILELIST=dv/unit/nodeplane/np_group.f).

==================================  ===========
figure                              value
==================================  ===========
cells                               95,596
registers                           17,240
register files                      58
worst slack                         +220 ps
worst slack in the layout estimate  +209 ps
==================================  ===========

4.8.3 Macros
~~~~~~~~~~~~

Each row has two message banks of 256 words of 64 bits, each of two 128-word register files, and the norm
ring of a group holds its four row pairs in two words of 128 bits for each of the MaxIter + 1 diagonals. Each
row pair has a cost RAM of 128 words of 256 bits (four register files) and a record RAM of 128 words of 128
bits (two register files). The first-pass copy of the border edges and the parent terms stay in flops. The
counts per group below were taken from the group's synthesis run, 58 register files in all.

=======================  ==========  ==========  ==================================================
macro use                per group   per engine  macro
=======================  ==========  ==========  ==================================================
message banks            32          256         fakeregfile_128x64
norm ring                2           16          fakeregfile_128x64
cost RAMs                16          128         fakeregfile_128x64
west and east records    8           64          fakeregfile_128x64
north and south records  0           24          in the core
=======================  ==========  ==========  ==================================================

4.8.4 Idle and flush
~~~~~~~~~~~~~~~~~~~~

A group is idle when no beat is in its pipeline from S2 to N and no norm ring write is pending. Its idle bit
returns through the exit register and the return chain, and the core ANDs the bits of all groups in one
register. The sequencer ends a tile, and a flush ends, only when its drain count has run out and that
register is set. The drain count runs 2L + 13 cycles from the last launch, which is longer than the round trip
of 2 · ChainHops + 3 cycles for every L of at least MinDisp at the specification's limit of 16 hops. The bit
seen when the count runs out therefore shows the last zigzag in flight, and the tile ends once every group
has drained it. No group output reaches the core while the store reports idle, and a checker asserts it.

The core and the groups leave reset ChainHops cycles apart. The core runs from the first cycle after
rst_n rises, while each group stays in reset for ChainHops more cycles. A word that the core issues in its
first cycle after reset reaches a group in the group's first cycle after reset, and the words that the core
issued in reset reach the group in its reset, which clears the valid bits of its edge register, so the
stream chains carry no reset. The idle bits and norm flags that return from the groups can be stale until
the first of them formed after a group's reset reaches the core, at most 2 · ChainHops + 1 cycles after
rst_n rises, so the return chains carry no reset either. The core counts these cycles in a line of its own
(groups_ready) and keeps the store closed until they have passed, by the rule below.

* No port of the store takes a transfer while a group is in reset. The tile port's cmd_ready is low, and
  the cost, import and seed ports open only for an active tile. A cost word offered during a flush is
  taken and dropped in the core, as at any other time, and reaches no group.
* The store does not report idle while a group is in reset or its returning bits are stale, and the
  core takes the groups' idle bits and the returning norm flags as low for that time.

The array checker asserts the rule for every cycle in which a group's rst_n is low (a_reset_closed). Its
checks across the core and the groups start when groups_ready rises.

4.8.5 North border copy
~~~~~~~~~~~~~~~~~~~~~~~

The tile's north border edge lies on the top lane of group 0 alone, so its first-pass copy is a unit of its
own, dgv_np_north_copy, which stands on the north edge of group 0 at the top of the column. It takes the
control word's beat through a chain of ChainHops registers and its reset through a reset chain of its own,
both like those of a group, and registers the beat at its edge. It therefore runs in group time, in step
with group 0, and no path of it crosses the column.

For every first-pass beat the copy writes the north message of group 0's top lane, which group 0 drives on
north_out at W, at address d. For every second-pass beat it reads address d at S3, and dgv_np_array sends the
word to group 0 at S4 in the first bank slot of north_in, with every other field zero. Both are one-cycle
paths like
the ports between groups, from the PE output registers of group 0 into the copy's flops and from the copy's
read register to the lane message registers of group 0. The copy writes and reads in the same cycles as the
south copy of a group, so the only second-pass beats that read a word before its first-pass write are bypass
beats, whose messages the PEs ignore. The ports of the copy are listed below, with stages in group time.

=====================  ====  =====  ======  =====================================================================
port                   dir   bits   stage   content
=====================  ====  =====  ======  =====================================================================
beat                   in    12     S2      beat of the control word (np_beat_t) from the copy's chain
top_msg                in    16     W       message of group 0's top lane to the north (msg of its north_out)
copy_word              out   16     S4      word read for the second-pass beat, the first bank slot of north_in
                                            of group 0
=====================  ====  =====  ======  =====================================================================

The copy holds 128 words of 16 bits in 2,048 flops, as the south copy of a group does. The store checker
dgv_np_north_copy_checker asserts that the copy holds the beat of group 0 at S2 and at W (a_copy_beat), that
it writes and reads in the cycles of the south copy of group 0 (a_copy_enables), that every second-pass beat
of group 0 at S4 takes the word of its own read (a_copy_read), and that every read for a beat that the PEs
do not bypass finds a word written by the first pass of its own zigzag (a_copy_written).

5 Scheduling and ordering
=========================

The scheduler hands a tile to an engine before the data that it reads are in memory, so that the engine's
cost channel, pyramid unit and store prepare it while the tile before it drains. It releases the tile once
those data have their write responses. The boundary unit issues no read and no write of a tile before its
release. The cost channel, the pyramid unit, the store and selection take the tile when it is issued.

A tile finishes when the store has swept it and every map, seed and export write of it has its write
response, which selection and the boundary unit report to the engine in command order. A tile never
finishes before its release, because the boundary unit starts none of its parts before it.

Outer iterations count from 1 at every level. A tile of outer iteration k can be issued when an engine has
room and every tile of iteration k − 1 of its level, in raster order up to the later of the tile itself and
its last neighbour, has been issued. It is released when all of those tiles have finished. A tile of the
lowest unfinished iteration of its level needs no such wait. Across levels, no tile of a level is released,
at any iteration, while a tile of the level above is in flight. The tiles of a level can be issued once
every tile of the level above has been issued, and a level is not started while a tile of the level two
above it is in flight, so tiles of at most two levels are in flight. The scheduler issues the lowest
iteration first and then in raster order, and the tiles of a level after those of the level above. Each
engine holds at most two tiles, and releases reach it on the tile interface (proceed), one per tile and in
command order.

Every requester of an engine's read client (the cost channel and the three read parts of the boundary
unit) posts a read only when it has room for every beat of it, so a read of a tile that waits for its
release never blocks the reads of a released tile.

The rule keeps the order of every access to the scratch area.

* An import read of a tile of iteration k returns the export of its neighbour at iteration k − 1, because
  that neighbour has finished before the release. A seed read returns the seed map of the level above for
  the same reason.
* An export write of a tile of iteration k goes to the slot that its neighbour read at iteration k − 1.
  The neighbour has finished before the release, so the slot is never overwritten before its last reader.
  The neighbour's read at iteration k + 1 waits in turn for this tile to finish.
* A boundary read is issued only after every write that it reads has its write response, so the order does
  not rely on the read DMA's hold, which covers only writes that the write DMA has taken.

The result never depends on the order, because a tile reads only iteration k − 1 data and its own exports go
to the other parity. The rule cannot deadlock. A tile waits only for tiles issued before it, the tiles of the
lowest unfinished iteration wait for nothing, and each engine and each part of its boundary unit takes its
tiles in command order. The oldest tile that waits for its release therefore waits only on tiles ahead of
it, which make progress.

The read DMA holds any read that overlaps a write in the write DMA's table, from the cycle the write DMA
takes the write, before its AW, until its response arrives. A write that still waits in its client is not
in the table, so the release rule above, not the hold, keeps boundary reads behind the writes that they
read. The write DMA shows its table of writes in flight (4 KB page and first and last beat of each) to the
read DMA through dgv_hazard_if. Every read client has its own queue of two requests in front of the AR
register, a head register and a spare register behind it. The head register is checked against every entry
of the table, and only heads that overlap no entry take part in the round-robin choice of the next AR. A held
read therefore stops only the later reads of its own client, and the other engine and the post units keep
reading while it waits. Reads of one client leave in the order the client made them. The cost channel and
the boundary unit of an engine share one client, so a held boundary read also holds the later image reads of
its own engine. A write that is ready for AW waits while the AR register holds an overlapping read, which
passed its check first.

The hazard compare, the arbiter and the load enables of the AR and slot registers read the head register
directly, so no read multiplexer of a queue lies on that path. A skid stage at the client port would have
left the queue's read multiplexer in front of the compare, and a head register in front of a FIFO would have
made the FIFO's push depend on the AR choice. A request is taken only while the spare register is empty, so
the spare loads every request taken and its load depends on the client handshake alone. Only the head
register and the two valid flags depend on the AR choice. The registers are loaded as listed below.

===============================================  ==================================  =========================
case                                             head register                       spare register
===============================================  ==================================  =========================
head empty or issuing, spare full                takes the spare's request           empty
head empty or issuing, spare empty               takes the request taken in this     empty
                                                 cycle, or is empty
head waiting (held, not chosen, or no room for   kept                                takes the request taken
an AR)                                                                               in this cycle, or is kept
flush or reset                                   empty                               empty
===============================================  ==================================  =========================

A head that issues is refilled in the same cycle, so one client alone can issue an AR in every cycle.

The hazard compare is made on the head register in every cycle in which the head competes for the AR, and
never only when it is loaded. A write enters the table in the cycle after the write DMA selects it, so a
read taken into the head register in the cycle of that selection already meets the write's entry in its
first cycle in the head. The cycles of that case are listed below for a write W and a read R that overlaps
it.

=========  ==============================================================================================
cycle      event
=========  ==============================================================================================
n          The write DMA selects W. R is taken from its client into the head register.
n + 1      W's entry is valid and R is in the head register. The compare finds the overlap, so R is held
           and takes no part in the choice of the AR.
m          W's B response is taken.
m + 1      The write DMA clears W's entry at the end of this cycle, so R is still held.
m + 2      R is no longer held and can be loaded into the AR register. Its AR is valid from m + 3.
=========  ==============================================================================================

A read that was already in the head register in cycle n and was chosen in that cycle is in the AR register
in cycle n + 1, and the write DMA then holds W's AW until that AR is taken, so the read returns the data from
before W. A hold flag computed when the head register is loaded would miss W's entry, which is why the
compare stays on the head register's outputs.

Assertions in both DMA checkers flag an AR that overlaps an issued write and an AW that overlaps a pending
read, and the read DMA checker flags an AR taken from a client whose head is held. The read DMA checker also
flags a request taken into a full queue, a head that is not refilled in the cycle after it issues while a
request waits behind it or arrives, a waiting head or spare register that changes, a queue that keeps a
request over a flush, and a valid head that overlaps an entry of the table and is not held.

The post-pass starts when every raw-map write of the final sweep has its write response. The scheduler gives
both post units the shadow set and the base of the raw maps, starts them, and ends the job when both report
done. Only the post-filter reads the raw maps. At half resolution it passes its output to the upsampler, which
writes the output maps. At full resolution it writes them itself, and the upsampler reports done at once.

The correctness invariants are checked as follows.

=====================================================  ====================================================
invariant                                              check
=====================================================  ====================================================
maps bit-identical to the model for every              top-level scoreboard against the C model
configuration
no message slot overwritten before its last reader     bound checker on the node-plane store
every boundary read returns the data last written      memory-model scoreboard and the read DMA's hazard
                                                       assertion
=====================================================  ====================================================

6 Error handling
================

An SLVERR or DECERR response on R or B ends the job with an error status. The scheduler stops issuing tiles,
both DMAs stop issuing bursts, every outstanding response is collected, and the engines and post units are
flushed before the next queued job starts. While the DMAs are stopped they also drop every request that a
client handed over but that was never issued, with its buffered write data, because it belongs to the failed
job. A software abort takes the same path and also empties the queue. The error output of a DMA is high for
one cycle per failed beat or response, so the first cause is kept by the scheduler.

The flush discards every issued tile in every unit of both engines, released or not, and the scheduler sends
no release during the flush and clears a release still on its way, as the boundary unit clears its count of
releases. No unit reports a done or takes a command while flush is high, in its first cycle too, and the
engine control reports no done to the scheduler. A tile whose engine done would have fallen in that first
cycle is discarded with the rest, and its updates are not counted. The drain waits for the outstanding
responses and for the units to be idle, never for a tile to finish, so a tile that waits for its release
cannot hold up the next job.

7 Performance
=============

The PE work of one node update is counted as 2L + 4 element-cycles. The utilization of a job is
updates · (2L + 4) / (128 · cycles), from the update and cycle counts of its completion record, so the one
cycle by which the zigzag period exceeds 2L + 4 counts as lost. The targets are listed below.

===========================================================  ===========================================
target                                                       measured by
===========================================================  ===========================================
PE utilization of at least 85 % over a hierarchical job at   top_util_hier on a 256x128 frame, three
L = 64 on 256x128 frames, at 200 cycles mean read latency    levels of eight full-plane iterations
1280x800 at 30 frames/s at L = 64                            make framerate, cycles of one 1280x800 job
at least 95 % of non-occluded valid pixels within one        scene generator and accuracy check of the
disparity on the synthetic scenes                            model and of the top-level test
fixed point more than one disparity from double              model comparison of the two modes
precision in at most 1 % of pixels
===========================================================  ===========================================

The utilization and frame-rate figures of this section were measured by the util test of the top-level
testbench (+TEST=util) with the memory and job settings below. They are those of the util tests' lines in
dv/tests/top.list and dv/tests/long/framerate.list and the testbench's defaults.

======================  ==========================================================================
setting                 value
======================  ==========================================================================
read latency            100 to 300 cycles, uniform (mean 200), drawn per burst, from its AR
                        handshake to the earliest offer of its first beat
write response latency  6 to 18 cycles, uniform (mean 12), from the later of the AW and the last W beat
AR, AW and W ready      high in 70 % of cycles, drawn every cycle
R and B valid           high in 80 % of the cycles in which a beat or response is due
R bursts                not interleaved
OV                      0
census window           5x5
cost weights            w_census = 4, w_ad = 2, ad_thresh = 32
post-pass               none
======================  ==========================================================================

A cost channel spends ceil(L / 8) cycles on each of the H(l) · 2^l level-0 rows of a step, twice that at
level 3 and four times at level 4. A step lasts T · (2L + 5) cycles or more, because the zigzag period is
2L + 5.

7.1 Loss account
----------------

Every lost element-cycle of a job is charged to one cause by a monitor per engine in the top-level testbench
(dv/tb/dgv_tb_loss.sv), from the state of the scheduler, the engine's command queues and the store's
sequencer. A launch is charged for its whole zigzag period, as useful work of its lanes, as idle lanes and
as the period beyond 2L + 4. Every other cycle of the job that lies outside a zigzag period is charged 64
element-cycles, to the first cause of the list below that applies. The util tests print the table, and a
residue between the causes and the completion record other than 0 fails them.

=====================================  ===========================================================
cause                                  charged when
=====================================  ===========================================================
one-column zigzags at tile edges       a zigzag holds fewer lanes than the tile has rows
edge tiles shorter than H(l)           the tile has fewer rows than H(l)
tiles of H(l) = 32 rows or less        H(l) is below 64 (levels 2 to 4)
store waits for imports                the next zigzag waits for west, east, north or south records
store waits for seeds                  the next zigzag waits for parent seeds
store waits to capture exports         the next zigzag waits for export room or an earlier tile
store waits for costs                  the next zigzag's column pairs are not all in the cost store
store waits for the norm prefetch      the next zigzag's norms are not read yet
command waits for selection            selection's command queue is full
command waits for the boundary unit    the boundary unit's command queue is full
two tiles wait for write responses     the engine holds two finished tiles and a tile is ready
scheduler's dependency rule            tiles of the level remain but none can be issued
tile start, drain and issue            the store plans, drains or takes a tile
level transitions                      the scheduler sets up a level or has issued all of its tiles
post-pass                              the post units run
job start                              before the engine's first zigzag at the first level
job end                                after the last tile of the job has been issued
=====================================  ===========================================================

The account of top_util_hier (256x128, L = 64, T = 8, three levels, two outer iterations, TW = 256, 64
and 32, 200 cycles mean read latency) is listed below, in shares of the 128 · cycles element-cycles of the
job, before and after tiles were issued ahead of their release. Both were measured by make test SUITE=top
TEST=top_util_hier in the team simulator (tools/README.rst), and both left a residue of 0. The levels of
the second account are given for the causes that the release changed.

=====================================  ========  ========  ========  ========  ========
cause                                  before    after     level 2   level 1   level 0
=====================================  ========  ========  ========  ========  ========
zigzag period beyond 2L + 4            0.64      0.70      0.07      0.13      0.51
one-column zigzags at tile edges       0.59      0.65      0.13      0.26      0.26
tiles of H(l) = 32 rows or less        3.90      4.31      4.31      0         0
store waits for imports                0.53      0.84      0.26      0.29      0.30
store waits for seeds                  2.72      2.84      0         1.79      1.05
store waits for costs                  9.62      0.37      0.37      0         0
scheduler's dependency rule            0.36      0         0         0         0
tile start, drain and issue            0.02      0.02      0.01      0.01      0.01
level transitions                      0.06      0         0         0         0
job start                              2.07      2.30      2.30      0         0
job end                                0.08      0.18      0         0         0.18
total lost                             20.59     12.21
utilization                            79.41     87.79
=====================================  ========  ========  ========  ========  ========

The causes left out of the table were 0 in both accounts. The shares after the change are of a shorter
job, so a fixed loss shows a larger share.

Costs were the largest cause. At levels 1 and 2 a column pair of costs takes 1024 cycles against a step of
1064, so the store waited at every tile start while the window filled (fronts 1 to 7 need four pairs in
2660 cycles of zigzags), and again until the cost channel had read the first image rows. A tile issued only
when ready started its cost channel after the tile before had ended. Issued ahead of its release, the next
tile's costs are formed during the drain of the tile before, when the cost channel is otherwise idle, which
removed nearly all of this cause. The seed reads of a tile wait for its release, so seeds remain the largest
wait. The 32-row tiles of level 2 cost a fixed share, because the cost channel's rate at level 2 allows no
more rows per step. The first tile's fill is charged to job start.

7.2 Cost channel at L = 16
--------------------------

The cost channel takes 2.15 and 2.34 cycles per level-0 row at levels 1 and 2 at L = 16, against
ceil(L / 8) = 2 (cost_rate_l16). The accounts of the same hierarchical job at L = 16 show where this
matters. They were measured by make test SUITE=top TEST=top_util_hier_l16_t32 and TEST=top_util_hier_l16_t4
in Verilator.

=====================================  ===============  ===============
figure                                 T = 32           T = 4
=====================================  ===============  ===============
step at levels 1 and 2, cycles         1184             148
costs of a step at rate 2, cycles      256              256
job cycles                             442,142          97,753
store waits for costs                  0.07 %           22.42 %
utilization                            87.54 %          49.50 %
=====================================  ===============  ===============

At T = 32, which is the specification's pairing for L = 16, a step lasts more than four times as long as its
costs take even at the missed rate, and the only cost wait is the window fill of the first tile at level 2.
The missed rate therefore costs no utilization there, nor at the other pairs (T = 8 at L = 64 and T = 4 at
L = 128), which do not miss. At T = 4 the cost channel is slower than the PEs at levels 1 and 2 even at its
nominal rate, and the missed rate lengthens those levels by about 7 % and 17 %.

7.3 Frame rate
--------------

make framerate runs one 1280x800 hierarchical job at L = 64, T = 8, three levels of two outer iterations
(eight full-plane iterations per level), TW = 1280, 640 and 320, OV = 0 and 200 cycles mean read latency
on the top level, and checks its maps against the model. The frame rate is 400 MHz divided by the cycle
count of the completion record. It runs outside CI.

The job took 12,458,604 cycles, which is 32.11 frames/s at 400 MHz against the target of 30, at a PE
utilization of 89.00 %. Its maps matched the model and its loss account left a residue of 0. It was
measured by make framerate-team-sim (tools/README.rst) on the store and array built as lane groups at two
chain hops, which take 157 cycles more than the store before them and leave the shares below unchanged.
The largest causes of its account are listed below.

=====================================  ========
cause                                  share
=====================================  ========
edge tiles shorter than H(l)           5.26 %
tiles of H(l) = 32 rows or less        4.76 %
zigzag period beyond 2L + 4            0.75 %
every other cause                      0.23 %
=====================================  ========

The last tile row of every level is short (800 = 12 · 64 + 32 rows at level 0, 400 = 6 · 64 + 16 at level
1, 200 = 6 · 32 + 8 at level 2), which the 256x128 job does not show.

8 Departures from the reference documents
=========================================

The design departs from the reference documents where listed below.

================  =====================================  ===========================================
topic             reference                              this design
================  =====================================  ===========================================
seeding           coarse messages are copied             the smoothness cost around the coarse winner
                                                         seeds the finer level
outer iterations  raster order                           every tile reads iteration k − 1
belief            after the last iteration               at each node's last update
store size        2HTL messages, 1 Mbit                  256 words per parity bank, 2 Mbit, and
                                                         H(T + 3)L costs
coarse costs      8-bit sums                             sums saturated at 32767
================  =====================================  ===========================================

Copying four L-word messages per coarse node would move about 131 MB per frame for level 1 alone at
1280x800, beyond the port. Reading iteration k − 1 makes results independent of the tile order and keeps
both engines busy when a level has one tile row.
