=============================================
Dungarvan-SDE Stereo Depth Engine: Interface
=============================================

1 Overview
==========

The block has one clock, one synchronous active-low reset, a 32-bit AXI4-Lite slave for registers and job
descriptors, a 128-bit AXI4 master for images, maps and scratch data, and one level interrupt. Software writes
a descriptor into the staging registers and writes SUBMIT. The block checks the descriptor and either queues
it or rejects it with a reason code. A queued job starts when the engines are free and a completion record is
free. When it ends, a completion record is pushed and the DONE status bit is set.

2 Ports
=======

The top level, dgv_top, has the flat ports listed below. Directions are seen from the block.

======================  =====  =====  ===========================================================
port                    dir    width  description
======================  =====  =====  ===========================================================
clk                     in     1      clock, 400 MHz
rst_n                   in     1      synchronous reset, active low, registered at each unit
irq                     out    1      interrupt, level, active high
s_axil_awaddr           in     12     register write address
s_axil_awprot           in     3      ignored
s_axil_awvalid          in     1
s_axil_awready          out    1
s_axil_wdata            in     32
s_axil_wstrb            in     4      byte enables, honoured on every RW register
s_axil_wvalid           in     1
s_axil_wready           out    1
s_axil_bresp            out    2      OKAY or SLVERR
s_axil_bvalid           out    1
s_axil_bready           in     1
s_axil_araddr           in     12     register read address
s_axil_arprot           in     3      ignored
s_axil_arvalid          in     1
s_axil_arready          out    1
s_axil_rdata            out    32
s_axil_rresp            out    2      OKAY or SLVERR
s_axil_rvalid           out    1
s_axil_rready           in     1
m_axi_awid              out    4      always 0
m_axi_awaddr            out    40
m_axi_awlen             out    8      0 to 15
m_axi_awsize            out    3      4 (16 bytes)
m_axi_awburst           out    2      INCR
m_axi_awlock            out    1      0
m_axi_awcache           out    4      0011
m_axi_awprot            out    3      000
m_axi_awvalid           out    1
m_axi_awready           in     1
m_axi_wdata             out    128
m_axi_wstrb             out    16
m_axi_wlast             out    1
m_axi_wvalid            out    1
m_axi_wready            in     1
m_axi_bid               in     4
m_axi_bresp             in     2
m_axi_bvalid            in     1
m_axi_bready            out    1
m_axi_arid              out    4      0 to 15, one per burst in flight
m_axi_araddr            out    40
m_axi_arlen             out    8      0 to 15
m_axi_arsize            out    3      4 (16 bytes)
m_axi_arburst           out    2      INCR
m_axi_arlock            out    1      0
m_axi_arcache           out    4      0011
m_axi_arprot            out    3      000
m_axi_arvalid           out    1
m_axi_arready           in     1
m_axi_rid               in     4
m_axi_rdata             in     128
m_axi_rresp             in     2
m_axi_rlast             in     1
m_axi_rvalid            in     1
m_axi_rready            out    1
======================  =====  =====  ===========================================================

3 Reset
=======

There is one clock domain, and its reset is also the reset of both AXI interfaces. The system must assert
rst_n together with the interconnect and the memory port, as AXI requires. Reset returns every unit to idle,
empties the descriptor queue and the completion FIFO, clears every status and enable bit, sets every
descriptor register to 0 and abandons any job. Responses to transactions issued before reset are never
expected after it. Abort stops a job without a reset.

rst_n is taken into one register in front of each unit, and the units see the reset only through these
registers. Every unit therefore enters and leaves reset one cycle after rst_n, and all of them in the same
cycle. The table below counts rising edges of clk, with edge k the first edge at which rst_n is low and edge
m the first edge after it at which rst_n is high. A single edge with rst_n low (m = k + 1) is a complete
reset.

==========  ============================================================================================
edge        event
==========  ============================================================================================
k           the reset registers take the low rst_n, and every AXI valid and ready output is low from
            this edge up to and including edge m, so no handshake completes at edges k + 1 to m
k + 1       every unit enters reset and stays in it up to and including edge m, and irq is low from
            this edge (the store passes the reset on to its lane groups through registers of its own,
            design specification, section 4.8.1)
m           the reset registers take the high rst_n, and s_axil_awready, s_axil_wready,
            s_axil_arready, m_axi_bready and m_axi_rready are high from this edge
m + 1       the units run, and the first access is accepted
==========  ============================================================================================

The ports accept a transfer only while the logic behind them is out of reset. A handshake can still
complete at edge k, on outputs driven in the cycle before it, and it is abandoned with everything else when
the units are reset at edge k + 1. An AXI master may raise a valid at edge m at the earliest, and that
access is accepted at edge m + 1.

rst_n is timed like every other input. It must change between 50 ps and 500 ps after the rising edge of
clk at the block's registers, the input delays of syn/dgv_top.sdc, and it loads only the 18 reset registers,
six in dgv_top and six in each engine.

4 Registers
===========

4.1 Map
-------

The register window is 4 KB. Registers are 32 bits wide at the byte offsets below. Address bits [1:0] are
ignored. A read of an unmapped offset returns 0 with SLVERR, and a write to one is ignored with SLVERR. A
write to a read-only register is ignored with OKAY.

============  ==============  ======  ====================================================================
offset        name            access  fields
============  ==============  ======  ====================================================================
0x000         ID              RO      0x44475631
0x008         CTRL            WO      [0] SUBMIT, [1] ABORT, write 1 with byte 0 enabled to act, reads 0
0x00C         STATUS          RO      [0] job running, [3:1] queued jobs, [6:4] completion records,
                                      [8] abort in progress
0x010         INT_STATUS      W1C     [0] DONE, [1] ERROR, [2] REJECT, [3] ABORT_DONE
0x014         INT_ENABLE      RW      same bits as INT_STATUS
0x018         REJECT_CODE     RO      [4:0] reason code of the last SUBMIT, 0 when it was accepted
0x020         COMP_ID         RO      [15:0] job ID, [18:16] status, [31] record valid
0x024         COMP_CYCLES     RO      cycles from job start to job end
0x028         COMP_UPDATES    RO      node updates of the job
0x02C         COMP_POP        WO      any write removes the head record, whatever its strobes
0x100         JOB_ID          RW      [15:0] job ID
0x104         FRAME           RW      [11:0] width W0, [26:16] height H0
0x108         ALGO            RW      [1:0] algorithm, [6:4] levels N, [8] half_res, [9] median_en,
                                      [13:12] census window
0x10C         DISP            RW      [7:0] L, [13:8] T
0x110         COST            RW      [3:0] w_census, [7:4] w_ad, [15:8] ad_thresh
0x114         SMOOTH          RW      [7:0] s, [30:16] K
0x118         OUTER           RW      [3:0] K(0), [7:4] K(1), [11:8] K(2), [15:12] K(3), [19:16] K(4)
0x11C         TILE01          RW      [11:0] TW(0), [27:16] TW(1)
0x120         TILE23          RW      [11:0] TW(2), [27:16] TW(3)
0x124         TILE4           RW      [11:0] TW(4), [20:16] OV
0x128         POST            RW      [7:0] uniqueness threshold, [15:8] conf_scale
0x130, 0x134  LEFT_BASE       RW      left image address, bits [31:0] and [39:32]
0x138, 0x13C  RIGHT_BASE      RW      right image address
0x140         IMG_STRIDE      RW      [31:0] bytes per image row, both images
0x148, 0x14C  DISP_BASE       RW      disparity map address
0x150         DISP_STRIDE     RW      [31:0] bytes per disparity row
0x158, 0x15C  CONF_BASE       RW      confidence map address
0x160         CONF_STRIDE     RW      [31:0] bytes per confidence row
0x168, 0x16C  SCRATCH_BASE    RW      scratch area address
0x170         SCRATCH_SIZE    RW      [31:0] scratch area size in bytes
0x180-0x1A0   SPATIAL_LUT     RW      36 bytes, entry 9 · phase + k at byte offset 9 · phase + k
0x1C0-0x1DC   RANGE_LUT       RW      32 bytes, entry r at byte offset r
============  ==============  ======  ====================================================================

Bits not listed read as 0. Unused bits of RW registers are not stored. The C header sw/dgv_regs.h gives the
same offsets, shifts and masks.

4.2 Descriptor fields
---------------------

The staging registers from 0x100 form the descriptor. Their legal values are listed below. The meaning of
each field is given in the design specification, section 2.

==================  ==============================================================================
field               legal values
==================  ==============================================================================
width, height       64 to 2048, 32 to 1280
algorithm           0 block-based, 1 tile-based, 2 hierarchical
levels N            1 to 4 for hierarchical jobs, ignored otherwise (one level)
half_res            finest level f = 1, else 0
census window       0 (5x5), 1 (7x7), 2 (9x7)
L                   16 to 128
T                   even, 4 to 32, with T · L at most 512
K(l)                1 to 15 at every level run by a tile-based or hierarchical job, ignored in
                    block-based jobs
TW(l)               even, 16 to 2048, at every level run
OV                  even, less than H(l) / 2 and TW(l) / 2 at every level run
every level run     at least 8 columns by 4 rows
bases               multiples of 16 bytes, the scratch base a multiple of 4 KB, so that every scratch
                    region starts on a 4 KB boundary
strides             multiples of 16 bytes, at least the row size (W0, 2 · W0 and W0 bytes)
scratch size        at least the size given in section 6.3
==================  ==============================================================================

A post-pass runs when half_res is 1, median_en is 1 or the uniqueness threshold is above 0. Without a
post-pass the final sweep writes the output maps directly.

5 Job flow
==========

5.1 Submit and reason codes
---------------------------

A write of 1 to CTRL.SUBMIT checks the staging registers. The write response is returned only after the check
has finished, at most 256 cycles later, so REJECT_CODE read after it belongs to that submit. An accepted
descriptor is copied, LUTs included, into the four-entry queue, and the staging registers may then be
rewritten for the next job. A rejected submit sets INT_STATUS.REJECT. The checks run in the order of the
codes below, and the first that fails gives the code.

====  ============  ===========================================================================
code  name          condition
====  ============  ===========================================================================
0     NONE          accepted
1     QUEUE_FULL    four jobs are already queued
2     ABORTING      an abort is in progress
3     ALGORITHM     algorithm field is 3
4     FRAME_SIZE    width or height out of range
5     RANGE_L       L out of range
6     ITER_T        T odd, below 4 or above 32
7     TL_PRODUCT    T · L above 512
8     CENSUS        census window field is 3
9     LEVELS        N out of range, or a level run smaller than 8 columns by 4 rows
10    OUTER         K(l) = 0 at a level run by a tile-based or hierarchical job
11    TILE_WIDTH    TW(l) odd, below 16 or above 2048 at a level run
12    OVERLAP       OV odd, or not below half of H(l) or of TW(l) at a level run
13    ALIGN         an image or map base not 16-byte aligned, a scratch base not 4 KB aligned, a stride not
                    a multiple of 16 or below the row size
14    SCRATCH       SCRATCH_SIZE below the size that the job needs
====  ============  ===========================================================================

5.2 Job start and completion
----------------------------

The head of the queue starts when no job is running and fewer than four completion records are held, so no
record is ever lost. At the start the descriptor is latched into the shadow set, which the job uses until it
ends. When the job ends a record (job ID, status, cycles, node updates) is pushed, INT_STATUS.DONE is set, and
INT_STATUS.ERROR is also set when the status is not OK. Software reads COMP_ID, COMP_CYCLES and COMP_UPDATES
and then writes COMP_POP. COMP_UPDATES counts the node updates of the tiles that have finished, with every
write response received, so a job that ends in an error or an abort counts only the tiles that finished before
it ended. The status codes are listed below.

====  ============  ===========================================================================
code  name          meaning
====  ============  ===========================================================================
0     OK            the job completed and its maps are written
1     READ_ERROR    an SLVERR or DECERR response on R
2     WRITE_ERROR   an SLVERR or DECERR response on B
3     ABORTED       ended by CTRL.ABORT
====  ============  ===========================================================================

The interrupt is the OR of the INT_STATUS bits that are enabled in INT_ENABLE, registered, so irq follows
INT_STATUS by one cycle. A status bit is set at the end of the cycle of its event. A write of 1 to it, with
byte 0 enabled, clears it at the end of the cycle after both the AW and the W of the write have been taken.

5.3 Abort
---------

A write of 1 to CTRL.ABORT empties the queue and ends the running job through the error path (section 7.3).
The running job gets a record with status ABORTED. The discarded queued jobs get no record. STATUS.abort
stays set until the block is idle, and then INT_STATUS.ABORT_DONE is set. An abort with no job running and an
empty queue sets ABORT_DONE at once.

6 Memory formats
================

6.1 Images and maps
-------------------

Both images hold 8-bit pixels, pixel (x, y) at base + y · IMG_STRIDE + x. The disparity map holds a 16-bit
little-endian value in 12.4 fixed point per pixel at DISP_BASE + y · DISP_STRIDE + 2x, with 0xFFFF for an
invalid pixel. The confidence map holds one byte per pixel at CONF_BASE + y · CONF_STRIDE + x, 0 for an
invalid pixel. The maps cover W0 by H0 pixels. The block writes no byte of a row beyond its last pixel.

6.2 Boundary records
--------------------

A boundary record holds one message: L 16-bit raw values in order of d, then the 16-bit norm, padded to
R = 16 · ceil((L + 1) / 8) bytes.

6.3 Scratch layout and size
---------------------------

The scratch area holds the regions below in this order. Each region starts on a 4 KB boundary, and its size
is rounded up to a multiple of 4 KB. The vertical and the horizontal borders of one level and parity are two
separate regions, as are each seed map and the two raw maps, and an empty region takes no space. nx(l) and
ny(l) are the tile counts of level l (design specification, section 2.5), W(l) and Hgt(l) the level size.

======================================  ============================================================
region                                  size in bytes
======================================  ============================================================
boundary buffers, for each level l run  for parity 0 and 1: (nx(l) − 1) · ny(l) · 2 · H(l) · R
by a tile-based or hierarchical job,    (vertical tile borders), then
finest level last                       (ny(l) − 1) · nx(l) · 2 · TW(l) · R (horizontal tile borders)
seed maps, for each level l from        Hgt(l) rows of ceil(W(l) / 16) · 16 bytes
f + 1 to f + N − 1
raw maps, when a post-pass runs         disparity: Hgt(f) rows of ceil(2 W(f) / 16) · 16 bytes, then
                                        confidence: Hgt(f) rows of ceil(W(f) / 16) · 16 bytes
======================================  ============================================================

The boundary regions of one level are placed as parity 0 vertical, parity 0 horizontal, parity 1 vertical
and parity 1 horizontal, and the levels follow each other from the coarsest to the finest. The required
SCRATCH_SIZE is the sum of the rounded regions. A block-based full-resolution job without a
post-pass needs none. Within a boundary buffer, the record for tile border b, tile i along the border,
direction (0 towards increasing coordinate, 1 towards decreasing) and position j along the border is at
((b · count + i) · 2 + direction) · length + j, times R, where count and length are those of the border kind.

7 AXI4 master
=============

7.1 Bursts
----------

Every burst is INCR with 16-byte beats, 1 to 16 beats long, and never crosses a 4 KB boundary. Addresses are
16-byte aligned. Partial beats of a write carry byte strobes. A read is issued only when its client has room
for the whole burst, so R is never back-pressured (rready is low only in reset, section 3). A write is
issued only when all its data is buffered, so W never waits for data.

7.2 IDs and ordering
--------------------

Every write uses AWID 0, so write responses return in order. Each read burst in flight uses its own ARID, 0
to 15, so up to 16 reads are in flight and the memory may return different IDs in any order. Beats of one ID
return in order. The block reads no address range while a write to an overlapping range is in flight (AW
issued, B not yet received). Apart from that rule, reads and writes of one job are independent and their
order on the bus is free.

The read clients are the two engines, the post-filter and the upsampler, and the image strip, boundary
record and seed reads of an engine all belong to its one client. A read held by that rule holds back the
later reads of its own client only. The ARs of one client appear on the bus in the order the client
made its requests, and the ARs of different clients are interleaved in any order, so reads of other clients
may pass a held read while it waits.

7.3 Error responses
-------------------

An SLVERR or DECERR response on R or B ends the running job. From the third cycle after the cycle in which the
response is taken, both DMAs take no new request from their clients and choose no new burst. A read already in
the AR register and a write already chosen for AW are still issued, the write with its data. Every outstanding
response is collected, the engines are flushed, the record gets status READ_ERROR or WRITE_ERROR (the first
error seen), and then the next queued job starts. Data beats of a failed read are discarded. Maps of a failed
job are incomplete.

8 Concurrent accesses
=====================

The outcome of each access that can meet a running job, a full queue, an abort or a reset is listed below.

=============================================  ========================================================
case                                           outcome
=============================================  ========================================================
SUBMIT with four jobs queued                   rejected with QUEUE_FULL, the queue is unchanged
SUBMIT during an abort                         rejected with ABORTING
descriptor register writes while a job runs    change the staging registers only, the running job and
                                               queued jobs keep their own copies
SUBMIT and ABORT in one write                  ABORT is taken first, so the submit is rejected with
                                               ABORTING
ABORT with jobs queued                         the queue is emptied, the running job ends with ABORTED
ABORT with nothing running                     the queue is emptied, ABORT_DONE is set at once
a second ABORT during an abort                 no further effect
AXI error with a job queued                    the running job ends with its error status, the queued
                                               job then starts and runs normally
AXI error during an abort                      the record keeps the first cause
COMP_POP with no record                        ignored
W1C write and a status event in one cycle      the event wins, the bit stays set
read of COMP_* while a record is pushed        returns the head record, which does not change until
                                               COMP_POP
job end with four records held                 cannot happen, because a job starts only when a record
                                               is free
reset at any point                             see section 3: everything is abandoned, no response
                                               from before the reset is delivered
an access in the first cycle after reset       accepted at edge m + 1, the second edge at which rst_n
                                               is high (section 3)
AW and W of a register write in either order   the write happens when both have arrived
a read over a write in flight, with reads of   the read waits for the write's B response, and so do
its own and other clients behind it            the later reads of its own client. Reads of the other
                                               clients are issued while it waits, before or after it
=============================================  ========================================================
