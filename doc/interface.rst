.. ============================================================================
.. interface.rst : Paita-LSR interface specification
.. ============================================================================

===================================
Paita-LSR Interface Specification
===================================

1. Function
===========

Paita-LSR is a dual-eye late-stage reprojection engine. For each eye it reads a
compressed RGB10 eye buffer from memory over its own AXI4 read manager, maps
every output pixel through a per-slice homography and a per-channel lens mesh,
filters the source bilinearly, composites up to three head-locked layers over
the result, applies an ordered dither and streams four pixels per display clock
to a panel in raster order. The two eyes are independent pipelines. They share
the APB register port and the display timing.

This document defines what is seen at the ports and in the registers. Every
number and rule that a reference model or a test needs is given here once.

2. Clocks and Resets
====================

The block has two clock domains.

The following table lists the domains.

============ ============ ======================================================
Clock        Nominal      Logic
============ ============ ======================================================
clk_core     320 MHz      APB port, both AXI managers, interrupts, every per-eye
                          pipeline unit, write side of the output FIFOs
clk_disp     232 MHz      display timing, read side of the output FIFOs, pixel
                          streams
============ ============ ======================================================

The clocks are unrelated. rst_core_n and rst_disp_n are active-low and are
sampled synchronously by their own clock. Each must be held low for at least
8 clocks of both domains.

Behaviour is specified for a core clock from one eighth to nine times the
display clock. Throughput figures, envelopes and the delays stated for the
nominal clocks hold at 320 and 232 MHz. UNDERFLOW_PIXELS counts at most one
substituted quad per core clock, so it is exact only while the core clock is
at least DISP_HACT / DISP_HTOT times the display clock. Below that the quads
waiting to be counted can reach 1,024, and 1,024 quads are then lost to the
count.

2.1 Reset of one domain alone
-----------------------------

No port accepts a transfer while the logic behind it is in reset. pready,
arvalid and rready are low in every clock in which rst_core_n is low, and
valid, sof, sol and eol of both pixel streams are low in every clock in which
rst_disp_n is low, also before a clock edge has sampled the reset, because
these outputs are gated by the reset input itself. irq_eye0 and irq_eye1 are
registered (section 3.1) and are low from the first clock edge that samples
rst_core_n low.

Every crossing (both output FIFOs, their counts of substituted pixels and every
event synchronizer) is reset as a unit. Each domain's reset is synchronized
into the other domain, and a crossing stays held, with both pointers and both
synchronizer chains cleared, until both sides are out of reset. Entries that
were in an output FIFO when either reset was asserted are lost.

The effect of each reset alone is given in the following table.

=================== ============================================================
Reset               Effect
=================== ============================================================
rst_core_n alone    Every register returns to its reset value, so CTRL clears
                    DISP_EN and both EYE_EN bits. The display timing sees
                    DISP_EN low within 4 display clocks, stops at once and
                    holds both streams idle until software sets DISP_EN again.
                    Until it stops, it keeps the display timing registers that
                    it started with, so every line streamed so far still has
                    DISP_HACT valid clocks.
                    A frame that was being streamed ends without its remaining
                    lines. Outstanding AXI reads are abandoned, because the AXI
                    subordinate is reset together with the core domain.
rst_disp_n alone    Both output FIFOs are flushed, the display timing restarts
                    from its reset state (frame number 0) and each eye that is
                    in a frame (STATUS) aborts it as for an underflow (section
                    12). The abort counts in ABORTS and sets
                    IRQ_STATUS.UNDERFLOW, and UNDERFLOWS does not count it.
                    Registers keep their values. When the reset ends, the
                    timing starts a new frame at line 0 if DISP_EN is set.
=================== ============================================================

In the first clock after rst_core_n rises, an APB access completes normally
(pready is high) and reads reset values. In the first display clock after
rst_disp_n rises, the streams are idle, and the first frame starts at line 0
once DISP_EN, as seen in the display domain, is set.

2.2 Clock crossings
-------------------

Single bits cross between the clock domains through two-stage synchronizers,
and counts cross as gray code through two-stage synchronizers. The frame and
slice events and the output quads cross through dual-clock FIFOs with
gray-coded pointers. A data word that crosses (a FIFO entry, the display
timing registers and FALLBACK_COLOR) is sampled only after a synchronized
control shows it stable.

Every path between the clocks must be shorter than one core clock period
(3,125 ps) of datapath delay, so that the bits of a gray-coded count land
within one capture clock of each other and a held data word settles before its
synchronized control. The layout constraints bound every crossing path to that
delay and do not check hold between the clocks.

The delay of a crossing is given as a range of edges of the receiving clock
after an edge of the sending clock. The low end is what an RTL simulation
shows at any phase of the two clocks. At the nominal clocks the range adds one
edge for a first synchronizer stage that resolves late and one for the
datapath delay of the crossing.

3. Ports
========

The top level is pa_lsr_top. All ports are flat. Ports of eye 1 are identical
to those of eye 0 with the prefix m1\_ or pix1\_ and the interrupt irq_eye1.

3.1 Clocks, resets and interrupts
---------------------------------

The following table lists the clock, reset and interrupt ports.

============ ====== ===== ======== ==============================================
Port         Dir    Width Domain   Description
============ ====== ===== ======== ==============================================
clk_core     in     1     core     core clock
rst_core_n   in     1     core     core reset, active low, synchronous
clk_disp     in     1     disp     display clock
rst_disp_n   in     1     disp     display reset, active low, synchronous
irq_eye0     out    1     core     level interrupt of eye 0, registered
irq_eye1     out    1     core     level interrupt of eye 1, registered
============ ====== ===== ======== ==============================================

3.2 APB4 subordinate
--------------------

The APB port is synchronous to clk_core. It never inserts wait states, so
pready is high in every access phase once the core domain is out of reset.

The following table lists the APB ports.

============ ====== ===== =====================================================
Port         Dir    Width Description
============ ====== ===== =====================================================
psel         in     1     select
penable      in     1     access phase
pwrite       in     1     write when high
paddr        in     16    byte address, bits 1:0 ignored
pwdata       in     32    write data
pstrb        in     4     write byte strobes
pprot        in     3     ignored
prdata       out    32    read data, valid in the access phase
pready       out    1     high in every access phase out of reset
pslverr      out    1     high for an address outside the register map
============ ====== ===== =====================================================

3.3 AXI4 read manager (per eye)
-------------------------------

Each eye has an AXI4 read manager with the AR and R channels only. The write
channels are absent. Signal names for eye 0 are listed in the following table.

============ ====== ===== =====================================================
Port         Dir    Width Description
============ ====== ===== =====================================================
m0_arvalid   out    1     address valid
m0_arready   in     1     address ready
m0_araddr    out    40    byte address, 32-byte aligned
m0_arid      out    6     read ID (section 11)
m0_arlen     out    8     beats minus one, 0 to 15
m0_arsize    out    3     always 3'b101 (32 bytes)
m0_arburst   out    2     always 2'b01 (INCR)
m0_arlock    out    1     always 0
m0_arcache   out    4     always 4'b0011
m0_arprot    out    3     always 3'b000
m0_arqos     out    4     always 0
m0_rvalid    in     1     read data valid
m0_rready    out    1     high in every clock once out of reset
m0_rdata     in     256   read data, byte k of the beat in bits 8k+7:8k
m0_rid       in     6     read ID
m0_rresp     in     2     OKAY, EXOKAY, SLVERR or DECERR
m0_rlast     in     1     last beat of the read
============ ====== ===== =====================================================

3.4 Pixel streams (per eye)
---------------------------

Each eye drives a pixel stream in the display domain. It has no backpressure.

============ ====== ===== =====================================================
Port         Dir    Width Description
============ ====== ===== =====================================================
pix0_valid   out    1     high in every active clock of a streamed frame
pix0_data    out    120   four pixels, pixel k in bits 30k+29:30k
pix0_sof     out    1     first active clock of a frame
pix0_sol     out    1     first active clock of a line
pix0_eol     out    1     last active clock of a line
============ ====== ===== =====================================================

Pixel k of a quad is output column 4q+k of the line, where q is the quad index.
Within a pixel, R occupies bits 9:0, G bits 19:10 and B bits 29:20. pix0_sof,
pix0_sol and pix0_eol are high only together with pix0_valid. All stream
outputs are registered, and valid, sof, sol and eol are then gated by
rst_disp_n (section 2.1).

4. Register Map
===============

Registers are 32 bits wide at word-aligned byte addresses. Reserved bits read
zero and ignore writes. A write updates only the bytes whose pstrb bit is set.
An access to an address not listed here completes with pslverr high, reads
zero and changes nothing. A write to a read-only register is ignored without
an error.

4.1 Global registers
--------------------

The global registers are listed in the following table.

======= ============ ==== ============ ===========================================
Offset  Name         Type Reset        Fields
======= ============ ==== ============ ===========================================
0x0000  ID           RO   0x5041_4C53  block identifier
0x0004  VERSION      RO   0x0001_0000  major 31:16, minor 15:0
0x0008  CTRL         RW   0x0000_0000  bit 0 DISP_EN, bit 1 EYE0_EN, bit 2 EYE1_EN
0x000C  STATUS       RO   0x0000_0000  bit 0 display running, bit 1 eye 0 in a
                                       frame, bit 2 eye 1 in a frame
0x0010  DISP_HACT    RW   768          9:0 active clocks per line (quads)
0x0014  DISP_HTOT    RW   780          11:0 total clocks per line
0x0018  DISP_VACT    RW   3072         11:0 active lines per frame
0x001C  DISP_VTOT    RW   3100         11:0 total lines per frame
0x0020  LATCH_LEAD   RW   1560         12:0 slice-latch lead in display clocks
======= ============ ==== ============ ===========================================

The display domain captures the display timing registers (0x0010 to 0x0020)
without synchronization while the timing is stopped, so they must be written
only while DISP_EN is clear. They must satisfy the following rules, and the
behaviour is undefined otherwise.

* 4 <= DISP_HACT and DISP_HACT + 1 <= DISP_HTOT.
* 32 <= DISP_VACT and DISP_VACT + 3 <= DISP_VTOT.
* 1 <= LATCH_LEAD <= 2 x DISP_HTOT.

4.2 Per-eye registers
---------------------

The registers of eye e start at base 0x1000 x (e + 1), so eye 0 is at 0x1000 and
eye 1 at 0x2000. Offsets below are relative to that base.

4.2.1 Shadow set
~~~~~~~~~~~~~~~~

The shadow set holds the per-frame configuration. Software writes the pending
registers and then sets COMMIT. At the next frame start, a committed set is
copied into the active set and COMMIT is cleared (section 6.2). Reading a
shadow register returns its pending value.

The shadow set is listed in the following table.

======= =============== ===== ======================================================
Offset  Name            Reset Fields
======= =============== ===== ======================================================
0x000   COMMIT          0     bit 0 COMMIT, written 1 to set, reads the pending bit
0x004   PREFETCH        4     3:0 prefetch lead in output lines, 0 stops the
                              prefetcher (section 14.8)
0x010   EB_BASE_LO      0     31:8 tile data base address bits 31:8
0x014   EB_BASE_HI      0     7:0 tile data base address bits 39:32
0x018   HDR_BASE_LO     0     31:5 header base address bits 31:5
0x01C   HDR_BASE_HI     0     7:0 header base address bits 39:32
0x020   SRC_SIZE        0     12:0 source width, 28:16 source height, in pixels
0x024   BORDER_MODE     0     bit 0: 0 clamp, 1 border color
0x028   BORDER_COLOR    0     29:0 RGB 10:10:10
0x02C   FALLBACK_COLOR  0     29:0 RGB 10:10:10
0x030   MESH_BASE_LO    0     31:5 mesh base address bits 31:5
0x034   MESH_BASE_HI    0     7:0 mesh base address bits 39:32
0x038   MESH_CTRL       0     bit 0 enable, 14:8 cell width, 22:16 cell height
0x03C   DITHER          0     1:0 panel depth: 0 10-bit, 1 8-bit, 2 6-bit
0x040   LAYER1_CTRL     0     bit 0 enable
0x044   LAYER1_BASE_LO  0     31:5 layer base address bits 31:5
0x048   LAYER1_BASE_HI  0     7:0 layer base address bits 39:32
0x04C   LAYER1_STRIDE   0     15:5 row stride in bytes
0x050   LAYER1_POS      0     9:0 first quad column, 27:16 first line
0x054   LAYER1_SIZE     0     9:0 width in quads, 27:16 height in lines
0x060   LAYER2\_...     0     as layer 1, at 0x060 to 0x074
0x080   LAYER3\_...     0     as layer 1, at 0x080 to 0x094
======= =============== ===== ======================================================

SRC_SIZE width and height must be multiples of 8 between 8 and 4,096. DITHER
value 3 is treated as 0. With the mesh enabled, the cell width times 64 must
equal the output width in pixels (4 x DISP_HACT) and the cell height times 64
must equal DISP_VACT, and the cell width must be at least 8.

4.2.2 Pose mailbox
~~~~~~~~~~~~~~~~~~

Software writes the nine homography coefficients and the pose tag to staging
registers and then writes POSE_COMMIT, which copies all ten into the committed
pose in one clock. At each slice latch the committed pose is copied into the
latched-pose table (section 6.3). The committed pose resets to identity
(A = E = I = 0x0001_0000, all others zero) with tag 0.

The pose mailbox is listed in the following table.

======= ==================== ==== ============ ===========================================
Offset  Name                 Type Reset        Fields
======= ==================== ==== ============ ===========================================
0x100   POSE_A               RW   0x0001_0000  coefficient a (section 8.1)
0x104   POSE_B               RW   0            coefficient b
0x108   POSE_C               RW   0            coefficient c
0x10C   POSE_D               RW   0            coefficient d
0x110   POSE_E               RW   0x0001_0000  coefficient e
0x114   POSE_F               RW   0            coefficient f
0x118   POSE_G               RW   0            coefficient g
0x11C   POSE_H               RW   0            coefficient h
0x120   POSE_I               RW   0x0001_0000  coefficient i
0x124   POSE_TAG             RW   0            15:0 tag of the staged pose
0x128   POSE_COMMIT          WO   0            bit 0: writing 1 commits the staged pose,
                                               reads zero
0x12C   POSE_COMMITTED       RO   0            15:0 tag of the committed pose
0x130   POSE_LATCHED0        RO   0            15:0 tag, 23:16 slice, bit 31 valid,
                                               of the table entry for even slices
0x134   POSE_LATCHED1        RO   0            as POSE_LATCHED0, for odd slices
======= ==================== ==== ============ ===========================================

4.2.3 Interrupts
~~~~~~~~~~~~~~~~

Each eye has one level interrupt. irq_eye is high while any bit of IRQ_STATUS
is set whose IRQ_ENABLE bit is also set. Writing 1 to a status bit clears it.
An event in the same clock as the clearing write leaves the bit set.

The interrupt registers are listed in the following table.

======= ============ ==== ===== ==============================================
Offset  Name         Type Reset Fields
======= ============ ==== ===== ==============================================
0x200   IRQ_STATUS   W1C  0     status bits below
0x204   IRQ_ENABLE   RW   0     enable bits, same positions
======= ============ ==== ===== ==============================================

The status bits are listed in the following table.

=== ============== ===========================================================
Bit Name           Set when
=== ============== ===========================================================
0   UNDERFLOW      the eye's stream underflowed, or a display reset aborted
                   the eye's frame
1   TILE_ERR       a tile data read returned SLVERR or DECERR
2   HDR_ERR        a header sector read returned SLVERR or DECERR, a header
                   byte was in error, or a base-plus-residual tile needed more
                   bits than its sectors hold or had a residual width of 11
                   to 15 (TILE_ERR is not set for these)
3   MESH_ERR       a mesh row read returned SLVERR or DECERR
4   LAYER_ERR      a layer row read returned SLVERR or DECERR
5   POSE_OVERRUN   a slice latch would overwrite a pose still in use, and the
                   frame was aborted
6   FRAME_START    a frame start reached the register file (every swap cycle,
                   whether or not a committed set was copied)
7   SLICE_LATCH    a pose was latched for the eye
=== ============== ===========================================================

4.2.4 Counters
~~~~~~~~~~~~~~

Each eye has 32 read-only counters of 32 bits at offset 0x400 + 4k. They wrap
and are cleared by a core reset or by writing 1 to CNT_CLEAR (offset 0x300, bit
0, reads zero). Counters not listed read zero.

The counters are listed in the following table.

=== ================= =========================================================
k   Name              Counts
=== ================= =========================================================
0   FRAMES            frames started by the eye
1   ABORTS            frames aborted (underflow, display reset, overrun,
                      disable)
2   UNDERFLOWS        underflow events
3   UNDERFLOW_PIXELS  pixels replaced by the fallback color after an underflow
4   TILE_ERRORS       tile data reads that returned SLVERR or DECERR
5   HDR_ERRORS        tiles completed as errors because of their header, and
                      base-plus-residual tiles that need more bits than their
                      sectors hold or have a residual width of 11 to 15 (not
                      counted in TILE_ERRORS)
6   MESH_ERRORS       mesh row reads that returned an error
7   LAYER_ERRORS      layer row reads that returned an error
8   POSE_OVERRUNS     slice latches that aborted a frame
9   TILE_READS        tile data reads issued
10  TILE_BEATS        tile data beats received
11  HDR_READS         header sector reads issued
12  MESH_BEATS        mesh beats received
13  LAYER_BEATS       layer beats received
14  LOOKUPS           demand tile lookups sent to the directory
15  MISSES            demand lookups that allocated a slot
16  PREFETCH_FILLS    prefetch lookups that allocated a slot
17  LOOKUP_STALLS     core clocks in which the lookup stage held a quad
18  TICKET_WAITS      core clocks in which the sampler waited on a ticket
19  QUADS_OUT         quads written into the output FIFO
20  PF_LOOKUPS        prefetch lookups sent to the directory
21  PF_DUPLICATES     tiles of the prefetch walk dropped by its duplicate
                      filter
22  PF_LATE           demand lookups that merged onto a fill that a prefetch
                      had allocated and that had not yet completed
23  PF_RETRIES        retried prefetch lookups that the directory accepted
                      (section 14.8.2)
24  PF_RETRY_LOST     drop reports discarded from a full retry buffer
=== ================= =========================================================

Every counter adds all events of a core clock together, including the
two events that LOOKUPS, MISSES, PREFETCH_FILLS and PF_LATE can have in one
clock (one in each directory half). UNDERFLOW_PIXELS adds 4 for each quad
replaced. LOOKUP_STALLS counts core clocks in which a quad was offered to the
cache and not taken. A demand lookup counts in PF_LATE when the read stage of
its directory half (section 17.2) finds the tile in a pending slot that a
prefetch allocated, or when it merges onto a prefetch allocation of the
previous clock.

A counter adds the events that its unit raises in a core clock at the end of
the next clock, and the read mux registers the addressed counter in the setup
phase. A read therefore returns every event raised at least 3 core clocks
before its access phase and none raised later, and a CNT_CLEAR write clears
every event raised up to and including its access phase and none raised
later. Counted from the ports, a beat on the R channel counts in TILE_BEATS,
MESH_BEATS or LAYER_BEATS, and the last beat of a failed tile data read in
TILE_ERRORS, in every read whose access phase is at least 4 clocks after the
beat. TILE_READS and HDR_READS count a read in the clock in which the AXI
engine grants it, at least one clock before its AR handshake. A quad counts
in QUADS_OUT in reads at least 4 clocks after it is written into the output
FIFO, and a frame start counts in FRAMES in reads at least 5 clocks after the
swap cycle.

4.2.5 Debug readback
~~~~~~~~~~~~~~~~~~~~

The debug window reads 256 bits from memory or from the eye's internal
memories without stopping the eye. Software writes DBG_ADDR, then writes
DBG_CTRL with START set and the target. BUSY is set until the result is in
DBG_DATA, and then DONE is set. START while BUSY is ignored, but the target
field is still written. A read uses DBG_ADDR as it stood at its START write and
the target of that write, and later writes to DBG_ADDR or DBG_CTRL do not
change them.

The debug registers are listed in the following table.

======= ============ ==== ===== ===============================================
Offset  Name         Type Reset Fields
======= ============ ==== ===== ===============================================
0x500   DBG_CTRL     RW   0     bit 0 START (write 1, reads zero), 5:4 target,
                                bit 8 BUSY, bit 9 DONE, bit 10 ERR (read only)
0x504   DBG_ADDR_LO  RW   0     address bits 31:0
0x508   DBG_ADDR_HI  RW   0     address bits 39:32 in 7:0
0x520   DBG_DATA0    RO   0     result bits 31:0
0x524   DBG_DATA1-7  RO   0     result bits 63:32 up to 255:224, at 0x524 to 0x53C
======= ============ ==== ===== ===============================================

The targets are listed in the following table.

====== ============ ===========================================================
Target Name         Address and result
====== ============ ===========================================================
0      MEMORY       32-byte aligned memory address, result the 32 bytes read
                    with the debug ID. ERR reports SLVERR or DECERR.
1      TILE_STORE   bits 11:2 slot, 1:0 row pair, 13:12 plane (0 R, 1 G,
                    2 B), result bits 159:0 hold the 16 texels of the row pair,
                    texel (row r, column c) in bits 10(8r + c) + 9:10(8r + c)
2      DIRECTORY    bits 9:0 slot, result the directory entry (section 14.4)
3      HDR_CACHE    bits 6:0 header cache line, bit 7 status. With bit 7 clear
                    the result is the sector that the line holds, or zero when
                    the line is not valid. With bit 7 set the result is the
                    line status below. ERR is never set.
====== ============ ===========================================================

The header cache of an eye has 128 lines in 32 sets of 4 ways. Line l is way
l mod 4 of set floor(l / 4) and can hold only a header sector whose column
floor(tx / 8) equals floor(l / 4) modulo 32. A line is invalid, pending while
its sector read is in flight, valid, or bad when that read returned SLVERR or
DECERR. The line status is laid out as in the following table.

======= ============ =========================================================
Bits    Field        Meaning
======= ============ =========================================================
1:0     STATE        0 invalid, 1 pending, 2 valid, 3 bad
2       LOCKED       the sector read is in flight or a fill still waits on
                     the sector, so the line is not replaced
13:8    SECTOR_COL   header sector column, floor(tx / 8)
22:16   SECTOR_ROW   header sector row, floor(ty / 4)
======= ============ =========================================================

The other bits read zero, and so do SECTOR_COL and SECTOR_ROW of an invalid
line. The sector that a line holds is at HDR_BASE + 32 (S SECTOR_ROW +
SECTOR_COL), with S as in section 7.1. A HDR_CACHE read takes place in one core
clock, at most two clocks after the header cache accepts it, and holds the
header lookups for those clocks. It sees every header fill of earlier clocks
and none of its own clock, so a sector that arrives in the clock of the read
reads as pending with a zero result.

5. Display Timing and Streams
=============================

One timing generator drives both streams. A line has DISP_HTOT clocks, of which
the first DISP_HACT are active in an active line. A frame has DISP_VTOT lines.
Lines 0 to DISP_VTOT - DISP_VACT - 1 are blanking lines and the remaining
DISP_VACT lines are active. Active line k is frame line DISP_VTOT - DISP_VACT + k.
Frame start is clock 0 of line 0, the first blanking line. Clocks are counted
as the streams show them, so clock 0 of an active line is the clock in which
the sol output of a streamed eye is high, and blanking lines keep the same
count.

The full-size timing is 780 clocks per line with 768 active and 3,100 lines with
3,072 active, which is 3,120 x 3,100 pixels in total and 3,072 x 3,072 active at
four pixels per clock.

The timing runs while DISP_EN, synchronized into the display domain, is set and
the crossing that carries its events into the core is out of reset. When
DISP_EN becomes set the timing starts at frame start. When it clears, the
timing stops at once and both streams are idle. Counted from the core clock
edge that ends the access phase of the CTRL write (section 2.2), clock 0 of
line 0 of the first frame begins at the 5th to 7th display edge after a write
that sets DISP_EN, and both streams are idle from the 5th to 7th display edge
after a write that clears it. The timing keeps a 2-bit frame number, which
increments at every frame start and is reset only by rst_disp_n, so the first
frame after that reset is number 0 and a frame after a DISP_EN restart
continues the numbering.

The display domain sees a CTRL write to an eye's enable (CTRL.EYE0_EN or
EYE1_EN) from the 2nd to 4th display edge after the core clock edge that ends
its access phase, and it samples the enable at the start of clock 0 of line 0
as it saw it in the clock before. A write that ends more than 4 display clocks
before the start of clock 0 of line 0 therefore applies to that frame, one that
ends 2 display clocks or less before it applies to the next frame, and one in
between to either. The core takes the enable in the clock after the swap cycle
(section 6.1), so a write between the two samples either starts a frame in the
core that is not streamed or streams a frame that the core does not start,
which underflows at its first active clock. A frame that starts with the eye
enabled is streamed whole, with valid high in exactly DISP_HACT clocks of each
of DISP_VACT lines. A frame that starts with the eye disabled keeps the eye's
stream idle.

6. Frames, Slices and Poses
===========================

6.1 Frame sequence
------------------

The frame start event crosses into the core domain, where the swap cycle begins
at the 5th to 7th core clock edge after the start of display clock 0 of line 0
(section 2.2), in display clocks 2 to 5 of line 0 at the nominal clocks. There,
for each eye, the register file swaps the shadow set (section 6.2), and in the
clock after the swap cycle, if the eye is enabled, its frame controller aborts
any frame still in progress, waits until no AXI read of the eye is in flight,
clears every per-frame structure (flush) and starts the frame. The flush
empties the tile directory with its pins, the recent-tile table, the prefetch
filter, the header cache, the sample queue, the layer FIFOs and row state, the
mesh row buffer and the compositor pipeline, and resets the fill tickets. A
header or tile read error therefore affects only the frame in which it was
returned. The frame number of the display timing travels with the event and is
carried by every quad of the frame from the coordinate generator to the output
FIFO.

A read of any client (tile data, header, mesh, layer or debug) is in flight
from the clock in which the AXI engine grants it, before its address is
issued, to the clock after its last beat. The flush therefore waits for every
read granted up to and including the clock in which it would take place, and
a read granted in that clock holds it back.

STATUS shows the eye in a frame from the second clock after the swap cycle,
also while the flush waits for reads in flight, until the eye has written the
last quad of the frame into the output FIFO or aborts the frame. Clearing
EYE_EN aborts that frame in the core domain at once, and the abort counts once
in ABORTS. Setting EYE_EN takes effect at the next frame start that samples it
(section 5).

6.2 Shadow swap and commit
--------------------------

The swap happens in one core clock, the swap cycle, once per frame start. It
copies the pending set into the active set if COMMIT, as registered at the end
of the previous clock, is set, and then clears COMMIT. An APB write that sets
COMMIT wins over the swap's clear. Writes to pending registers in the swap
cycle take effect after the copy.

The outcomes of an APB write relative to the swap cycle are given in the
following table.

========================================== ====================================
APB access phase                           Outcome
========================================== ====================================
COMMIT set before the swap cycle           set applied at this frame start
COMMIT set in the swap cycle               set applied at the next frame start
pending register written before the swap   value in the set applied with COMMIT
pending register written in the swap cycle value in the next committed set
========================================== ====================================

6.3 Slices and the pose latch
-----------------------------

A slice is 32 active lines. Slice s covers active lines 32s to 32s + 31, and a
last partial slice covers the remaining lines. The timing raises the latch
event of slice s LATCH_LEAD display clocks before clock 0 of active line 32s.
The event crosses into the core domain with the slice number. The latch cycle,
the core clock in which the register file takes the event, begins at the 5th to
7th core clock edge after the start of the display clock of the latch event
(section 2.2), in display clocks 2 to 5 counted from the event clock as clock 0
at the nominal clocks. In the latch cycle, the committed pose and its tag are
copied into entry s mod 2 of the eye's latched-pose table, marked with slice s.
The valid bits of both entries are cleared at every frame start.

A POSE_COMMIT write whose access phase falls in the latch cycle is applied at
the end of that clock, after the copy. Its pose therefore belongs to the next
latch, not to slice s. A commit in any earlier clock belongs to slice s.

The coordinate generator emits the first quad of slice s only after entry
s mod 2 holds slice s, and every quad of slice s is mapped with that pose. A
latched pose therefore governs every pixel of its slice and no pixel of the
slice before it.

If the latch of slice s finds entry s mod 2 still in use for slice s - 2 (the
coordinate generator has not finished slice s - 2), the frame is aborted and
IRQ_STATUS.POSE_OVERRUN is set. This happens only after the eye has fallen
about 30 lines behind the display. The output FIFO then holds no entry of the
current frame, so with display timing that follows the rules of section 4.1
the underflow of section 12 aborts the frame first, and the overrun cannot be
seen at the ports. The check guards the latched-pose table all the same. The
latch that overruns still copies its pose into the entry and sets
IRQ_STATUS.SLICE_LATCH, and the quads that the coordinate generator maps
after it belong to the aborted frame and are discarded. When the generator
finishes slice s - 2 in the latch cycle itself, the latch may count as an
overrun or not.

With a LATCH_LEAD shorter than the time that the first quad of a slice takes
from the latch to the output FIFO, every frame underflows at its first active
clock.

7. Eye-Buffer Format
====================

7.1 Tiles and addresses
-----------------------

The source image of an eye is Ws x Hs pixels of RGB10A2 (SRC_SIZE), divided
into 8 x 8 tiles. Tile (tx, ty) covers columns 8tx to 8tx + 7 and rows 8ty to
8ty + 7. The number of tiles per row is T = Ws / 8.

Each tile has one 256-byte slot at EB_BASE + 256 (T ty + tx). A stored tile
uses the first N sectors (32 bytes each) of its slot, N from 1 to 8, and the
engine reads exactly those N sectors as one burst.

The one-byte headers of a block of 8 x 4 tiles form one 32-byte header sector.
With S = ceil(T / 8) sectors per block row, the header of tile (tx, ty) is
byte 8 (ty mod 4) + (tx mod 8) of the sector at
HDR_BASE + 32 (S floor(ty / 4) + floor(tx / 8)).

Memory is little-endian. A 32-bit pixel word holds R in bits 9:0, G in 19:10,
B in 29:20 and alpha in 31:30. Alpha is ignored by the engine.

7.2 Header byte
---------------

The header byte is laid out as in the following table.

====== =========== ============================================================
Bits   Field       Meaning
====== =========== ============================================================
7:6    MODE        0 constant, 1 base plus residual, 2 raw, 3 reserved
5:3    RESERVED    must be zero
2:0    SECTORS     N - 1, the number of stored sectors minus one
====== =========== ============================================================

A header byte is an error (section 13) if MODE is 3, RESERVED is not zero, a
constant tile has N other than 1 or a raw tile has N other than 8. Its tile is
not read. A base-plus-residual tile is read before its widths are known, and
one that needs more bits than its N sectors hold, or has a residual width of
11 to 15, is then decoded as an error tile in the same way.

7.3 Modes
---------

Constant
  Bytes 0 to 3 of the slot hold one pixel word, and every pixel of the tile has
  its color. Bytes 4 to 31 are ignored.

Raw
  Pixel p = 8r + c (row r, column c within the tile) is the pixel word at bytes
  4p to 4p + 3.

Base plus residual
  The N stored sectors form a bit stream in which bit k is bit k mod 8 of
  byte floor(k / 8). Bits 47:0 hold the channel fields listed below. From bit
  48 on, the residuals follow for p = 0 to 63, and for each pixel the R, G and
  B residuals in that order, each w bits wide (w of that channel), least
  significant bit first. A channel value is (base + residual) mod 1,024. A
  width of 0 gives every pixel the base. The tile needs
  48 + 64 (wR + wG + wB) bits, which must not exceed 256 N.

The base-plus-residual fields are listed in the following table.

====== ========= ==============================================================
Bits   Field     Meaning
====== ========= ==============================================================
9:0    R base    10-bit base
13:10  R width   residual width wR, 0 to 10 (11 to 15 are errors)
23:14  G base    10-bit base
27:24  G width   residual width wG, 0 to 10
37:28  B base    10-bit base
41:38  B width   residual width wB, 0 to 10
47:42  unused    ignored
====== ========= ==============================================================

Bits of the stream beyond the tile's need are ignored.

8. Coordinates
==============

8.1 Homography
--------------

Output pixel (x, y) has integer coordinates, x from 0 to 4 DISP_HACT - 1 and
y the active line. The nine coefficients are signed 32-bit integers. a, b, c,
d, e, f and i are in units of 2^-16 and g and h in units of 2^-32. The engine
evaluates exactly

* X = a x + b y + c (units of 2^-16),
* Y = d x + e y + f (units of 2^-16),
* W = 2^16 i + g x + h y (units of 2^-32).

The ideal source position is (2^16 X / W, 2^16 Y / W) in source pixels, where
pixel centers lie on integers. The identity pose maps every output pixel onto
the source texel at the same position.

8.2 Lens mesh
-------------

With the mesh enabled, the mesh has 65 x 65 vertices covering the output's
active area in 64 x 64 cells of cw x ch pixels (MESH_CTRL). Each vertex holds a
signed 16-bit x and y offset per channel in units of 1/64 pixel. Vertex
(j, i) (column j, row i) occupies 12 bytes at MESH_BASE + 780 i + 12 j, as
R dx, R dy, G dx, G dy, B dx, B dy, each a little-endian 16-bit value.

For pixel (x, y), the cell is (J, I) = (floor(x / cw), floor(y / ch)) and
(u, v) = (x - cw J, y - ch I). With N = cw ch and o(j, i) a vertex offset of one
channel and axis, the mesh numerator is

  M = (cw - u)(ch - v) o(J, I) + u (ch - v) o(J + 1, I)
  + (cw - u) v o(J, I + 1) + u v o(J + 1, I + 1),

and the offset is M / N in units of 1/64 pixel. With the mesh disabled, M is 0.

8.3 Channel coordinate
----------------------

For each channel and axis, the source coordinate in units of 1/64 pixel is

  s = floor(64 * 2^16 X / W + M / N)

for the x axis (Y in place of X for the y axis), evaluated exactly with one
floor. There is no intermediate rounding. A reference model may add the two
terms in double precision and floor once. It then agrees with the engine
except very close to a 1/64 boundary, where double precision can floor to the
wrong side (seen for W near 2^45), so such sums must be settled in exact
integer arithmetic.

A pixel is out of range if W < 2^28 (W below 1/16) or if any of its six
channel coordinates lies outside -65,536 <= s < 262,144 (from -1,024 to
4,096 pixels). All three channels of an out-of-range pixel output the border
color (section 9), in both border modes.

9. Filter
=========

For a channel coordinate pair (sx, sy), the texel indices are i0 = floor(sx /
64) and j0 = floor(sy / 64) and the fractions are fx = sx mod 64 and fy =
sy mod 64, so 0 <= fx, fy <= 63. The filter reads the four texels t(i, j) at
i in {i0, i0 + 1} and j in {j0, j0 + 1}, of that channel.

* Clamp mode (BORDER_MODE 0): each texel index is clamped to 0 to Ws - 1
  (column) or 0 to Hs - 1 (row) before the read.
* Border mode (BORDER_MODE 1): a texel outside the source image takes the
  channel value of BORDER_COLOR.

A texel of a tile whose fill failed (section 13) takes the channel value of
the active FALLBACK_COLOR, and the output pixel is flagged as an error
internally.

The weighted sum is

  S = t(i0, j0)(64 - fx)(64 - fy) + t(i0 + 1, j0) fx (64 - fy)
  + t(i0, j0 + 1)(64 - fx) fy + t(i0 + 1, j0 + 1) fx fy,

and the filtered value, with 10 integer and 4 fraction bits, is
F = floor((S + 128) / 256), from 0 to 16,368. An out-of-range pixel has
F = 16 times the border color channel. Out-of-range pixels and error pixels
pass through the compositor and the dither like any other pixel.

10. Compositing and Dither
==========================

10.1 Layers
-----------

Layer 0 is the warped eye buffer and is opaque. Layers 1 to 3 are head-locked
rectangles in output coordinates. Layer l covers quad columns LAYERl_POS.qx0
to qx0 + qw - 1 and lines y0 to y0 + h - 1, and is sampled 1:1. Each layer pixel
is 64 bits of premultiplied RGBA with R in bits 9:0, G in 25:16, B in 41:32 and
alpha A in 57:48. Other bits are ignored. Row r of the layer (line y0 + r)
starts at LAYERl_BASE + r LAYERl_STRIDE, and output quad column qx0 + q of
that line is the 32 bytes at offset 32 q.

Layers are blended bottom to top, layer 1 first, over each pixel inside their
rectangles. With C the 10.4 value so far, L a layer channel and a' = A +
floor(A / 512), the result is

  C' = min(16,383, 16 L + floor((C (1,024 - a') + 512) / 1,024)).

The layer registers belong to the shadow set, so a new rectangle, base or
stride takes effect at the frame start that swaps it in (section 6.2) and
holds for the whole frame.

10.1.1 Visible part
~~~~~~~~~~~~~~~~~~~

The visible part of a layer is the part of its rectangle inside the active
area, which is quad columns below DISP_HACT and lines below DISP_VACT. Only
the visible part is read and blended. The outcomes at the edges of the active
area and between layers are given in the following table.

==================================== ===========================================
Case                                 Outcome
==================================== ===========================================
LAYERl_CTRL.enable clear             Nothing is read or blended
Enabled with qw = 0 or h = 0         As disabled
qx0 >= DISP_HACT or y0 >= DISP_VACT  As disabled
qx0 + qw > DISP_HACT                 Columns from DISP_HACT on are neither read
                                     nor blended
y0 + h > DISP_VACT                   Rows on lines from DISP_VACT on are neither
                                     read nor blended
Layers that overlap                  Every pixel blends each layer that covers
                                     it, layer 1 first
Rows that overlap in memory          Every row is read from its own address,
(LAYERl_STRIDE below 32 qw, or 0)    so shared bytes are read once per row
==================================== ===========================================

10.1.2 Reads and FIFOs
~~~~~~~~~~~~~~~~~~~~~~

Each eye reads the visible rows of its enabled layers with the layer IDs of
section 11. A layer reads its rows in line order, and a row is read from its
first visible quad as bursts of at most 16 beats in address order. A burst
ends early at the end of the row, at a 4 KB boundary and at the end of a
256-quad piece (section 10.1.3). Every visible quad is read exactly once per
frame. Reading starts at the flush, in the vertical blanking, so the first
rows are resident before the first active line.

Each layer has its own FIFO. A read is requested once the layer's FIFO has
room for all of its beats beside the quads it holds and the beats of the
layer's reads already in flight, the layer has fewer reads in flight than the
limit below, and fewer than 16 of its pieces have been requested in full and
not yet passed on in full to the compositor. When several layers can request,
the one whose next read belongs to the lowest line goes first, and the lower
layer on a tie. The layer reads of an eye reach the AR channel in the order
of that choice. A piece is passed to the compositor only after its last read
has returned, so a FIFO holds one whole piece of 256 quads and the first 128
quads of the next.

Every read of layer l carries the layer's own ID (section 11), and a layer
keeps several reads in flight on that ID. Their beats return in issue order,
so each beat belongs to the oldest read of its layer. The sizes and the budget
are given in the following table.

============================== ================================================
Quantity                       Value
============================== ================================================
FIFO per layer                 384 quads of 160 bits (60 Kbit), 180 Kbit for
                               the three layers of an eye
Reads in flight per layer      at most 16
Layer budget per line          64 DISP_HTOT / 195 visible layer quads, rounded
                               down and at most 256, summed over the enabled
                               layers (256 quads, or 1,024 pixels, at
                               DISP_HTOT 780, and 64 quads at DISP_HTOT 195)
============================== ================================================

The compositor waits for no layer when every line holds at most the layer
budget of visible layer quads, for any row width from one quad, any position,
any overlap of the layers and read latency uniform between 150 ns and 1 us,
while at least half of the R-channel clocks are free for layer beats. The cap
of 256 quads keeps every row within the budget to one piece, because a FIFO
of 384 quads cannot hold a row of two pieces ahead of the compositor. Above
the budget the output stays exact, but the eye can underflow.

10.1.3 Read errors
~~~~~~~~~~~~~~~~~~

A visible row is judged in pieces of up to 256 quads from its first visible
column, so a row of at most 256 visible quads is one piece. If any beat of any
read of a piece returns SLVERR or DECERR, every quad of the piece is
transparent (L = 0 and A = 0). A row of at most 256 visible quads is therefore
transparent as a whole. Other pieces, rows and layers are not affected, and
the compositor stays aligned because a failed piece still delivers its quads.
Every read with a failed beat counts once in LAYER_ERRORS and sets
IRQ_STATUS.LAYER_ERR, so a row with two failed reads counts twice.

10.1.4 Abort and flush
~~~~~~~~~~~~~~~~~~~~~~

At an abort the layer fetch stops requesting, withdraws a request that has not
been granted, drops every beat that returns afterwards and offers no quad
until the next flush. Dropped reads count nothing. The flush waits until no
read of the eye is in flight (section 6.1), then empties the FIFOs and
restarts every layer at its first visible row, so no quad of an aborted frame
reaches a later frame.

10.2 Ordered dither
-------------------

The dither matrix D is the 4 x 4 Bayer matrix with rows (0, 8, 2, 10),
(12, 4, 14, 6), (3, 11, 1, 9) and (15, 7, 13, 5), indexed by D[y mod 4][x mod 4]
for output pixel (x, y). The output channel O (in a 10-bit container) is
given in the following table.

======= ===============================================================
DITHER  Output
======= ===============================================================
0, 3    O = min(1,023, floor((C + D) / 16))
1       O = 4 min(255, floor((C + 4 D) / 64))
2       O = 16 min(63, floor((C + 16 D) / 256))
======= ===============================================================

With DITHER 0 and the identity pose, every output channel equals its source
texel.

11. AXI Usage
=============

Every read is an INCR burst of 32-byte beats. Responses may return in any
order across IDs and may interleave beat by beat, and the reads of one ID
return in the order in which they were issued, as AXI requires. A tile,
header, mesh or debug ID is never reused while a read with that ID is
outstanding. A request that a client makes on such an ID before that read has
delivered its last beat waits until it has, and the requests of other clients
are granted in the meantime. Each layer has one ID of its own and keeps
several reads in flight on it (section 10.1.2). m0_rready is high in every
clock out of reset, because buffer space is reserved for every read before its
address is sent.

The ID pools and bursts are listed in the following table.

============ ======== ==========================================================
Client       IDs      Reads
============ ======== ==========================================================
tile data    0 to 47  1 to 8 beats at a tile slot, 48 in flight at most
header       48 to 55 1 beat, one header sector
mesh rows    56, 57   1 to 16 beats, never crossing a 4 KB boundary
layer rows   58 to 60 1 to 16 beats, never crossing a 4 KB boundary or a
                      256-quad piece (section 10.1.2). Layer l uses ID
                      57 + l for every read
unused       61, 62   never issued
debug        63       1 beat
============ ======== ==========================================================

When several clients request in one clock, mesh rows go first, then headers,
then tile data, then layers, then debug.

A read fails if any of its beats returns SLVERR or DECERR. EXOKAY is treated as
OKAY. Every beat of a failed read is still accepted.

Each vertex row of the mesh is read on its own as the 25 or 26 beats that
cover its 780 bytes, so a beat shared by two rows is read twice. A frame with
the mesh enabled reads vertex rows 0 to 64 once each, starting at the flush,
and keeps at most four rows resident. The coordinate generator and the
scan-ahead generator (section 14.8) read the resident rows. A row is replaced
only after the coordinate generator has released it, and the scan-ahead
generator reads only cell rows at or after that release. Its probes wait for
rows not yet resident, so with cells of fewer than about PREFETCH.LEAD + 2
lines its lead can fall short of PREFETCH.LEAD.

12. Output FIFO and Underflow
=============================

Each eye has an output FIFO of at least 512 quads between the core and display
domains. Every entry carries its 2-bit frame number and its start-of-frame and
end-of-line marks. In each active clock of a streamed frame the display side
pops one entry.

The display side enforces the following rules.

* While the timing is not running, every entry is discarded.
* Entries whose frame number is not the current frame's are discarded.
* From frame start to the first active clock, the current frame's
  start-of-frame entry is held at the head and not popped.
* The frame underflows if, at its first active clock, the head is not the
  current frame's start-of-frame entry, or if in any later active clock the
  FIFO holds no entry of the current frame.

After an underflow, every remaining active clock of the frame outputs
FALLBACK_COLOR in all four pixels, without dither, with the usual markers, and
the rest of the frame's entries are discarded. The event and the substituted
pixels are counted, IRQ_STATUS.UNDERFLOW is set and the eye aborts its frame.
The next frame is streamed normally if its data arrives in time.

The display takes FALLBACK_COLOR from the active set at every frame start,
after the swap. At the nominal clocks it does so at the latest 12 display
clocks after the start of clock 0 of line 0, before the first active clock of
any timing allowed by section 4.1, so an underflow outputs the FALLBACK_COLOR
of the active set that its frame started with.

A frame that the core aborts while the display streams it, for example by
clearing EYE_EN, underflows in the display once the output FIFO holds no more
of its entries. That underflow counts in UNDERFLOWS and sets
IRQ_STATUS.UNDERFLOW, and the frame counts once in ABORTS.

After an abort, the eye writes nothing into the output FIFO until its next
flush, except a quad that was offered to the FIFO before the abort and not yet
taken. That quad is still written, because an offer to the crossing is never
withdrawn, and it carries the aborted frame's number. Every quad that was already in the compositor at the abort is dropped.

An entry four frames old carries the current frame's number again. It is
never shown, because it cannot stay in the FIFO that long. The eye writes a
quad while its frame is current or, late, shortly after the next frame has
started. From the frame start at which an entry becomes two frames old, that
entry and every entry ahead of it belong to other frames. The display side
then discards one of them in every display clock, whether the timing is
running or stopped and whether the eye is enabled or not. A quad still
offered from an aborted frame is written within a few clocks of that frame
start, because the first discard makes room for it. Every such entry is
therefore gone at most 530 display clocks after that frame start, and sooner
when fewer entries are queued, because the eye writes at most DISP_HACT x
DISP_VACT quads in a frame. Two frames of any legal timing last longer than
that discarding, so the entry is gone before its number comes round. A reset
of either domain empties the FIFO. A frame cut short by clearing DISP_EN can
be shorter, so software must not start a frame less than 300 display clocks
after the previous frame start. Faster restarts can bring an entry's number
round while it waits, and the entry may then be shown in the new frame.

13. Errors and Recovery
=======================

Every error has one outcome, and the engine never waits for anything that may
not come.

The outcomes are listed in the following table.

=============================== ================================================
Event                           Outcome
=============================== ================================================
SLVERR or DECERR on tile data   The tile decodes as FALLBACK_COLOR and is
                                marked as an error tile. TILE_ERRORS counts it
                                and IRQ_STATUS.TILE_ERR is set. The slot is
                                replaced like any other, so a later fill of the
                                same tile reads it again
SLVERR or DECERR on a header    The sector is held as bad until it is replaced.
sector                          Every fill waiting on it, merged ones
                                included, completes as an error tile in ticket
                                order without reading its tile. HDR_ERR is set
Header byte in error            An error tile, as for a header read error. The
(section 7.2)                   tile is not read
Underflow                       Section 12
Abort                           The coordinate generator, prefetcher and layer
                                fetch stop, the sample queue and the compositor
                                pipeline are discarded, outstanding reads
                                complete and are dropped, and the eye waits for
                                the next frame start. Addresses of the aborted
                                frame already queued for the AR channel are
                                still issued, and the next flush waits for
                                their reads
Display reset alone             Section 2.1, the eye aborts as for an underflow
Mesh row read error             Zero offsets for every vertex row whose own
                                read returned a failed beat, counted once per
                                row, MESH_ERR set. Rows dropped by an abort
                                report nothing
Layer row read error            The row, or its 256-quad piece, is transparent.
                                Each failed read counts in LAYER_ERRORS and
                                sets LAYER_ERR (section 10.1.3). Reads dropped
                                by an abort report nothing
Memory stall of 50 us           Underflow in the current frame, clean output
                                from the next frame
=============================== ================================================

14. Tile Cache
==============

The decompressed tile cache is internal, but its rules fix the order in which
memory is read and what a debug read of the directory returns.

14.1 Organization
-----------------

The cache holds 1,024 tiles per eye in two halves of 512 slots. Half h holds
tiles whose column tx has parity h. Each half is 8-way set associative with 64
sets, and the set of tile (tx, ty) within its half is (floor(tx / 2) + ty)
mod 64 (section 17.7).

14.2 Slot protocol
------------------

The slot protocol, its allocation rules, the set occupancy check and the
results of its model checking are given in section 17.

14.3 Store
----------

The store keeps each channel in its own plane of 8 banks. Bank (h, p) of a
plane holds row pair p (rows 2p and 2p + 1) of the tiles in half h, as one
160-bit word of 16 texels per tile. A fill writes the 4 banks of its half in
every plane in one clock.

14.4 Directory entry readback
-----------------------------

A DIRECTORY debug read returns the entry of a slot with the following layout.

======== ============ =========================================================
Bits     Field        Meaning
======== ============ =========================================================
1:0      STATE        0 invalid, 1 pending, 2 valid, 3 error
10:2     TX           tile column
19:11    TY           tile row
35:20    TICKET       fill ticket
57:36    PIN          pin sequence number
58       PIN_VALID    a queued quad has referenced the slot in this frame
59       HELD         held by the recent-tile table
60       PREFETCHED   filled by prefetch and not yet referenced by demand
======== ============ =========================================================

A DIRECTORY read completes within a few clocks also while the eye is aborted,
and it then returns the entry as the abort left it.

14.5 Lookup windows
-------------------

For each channel the lookup forms the window that holds the four texel pairs
of a quad after the clamp of section 9. A pixel that is out of range, or
whose four texels all lie outside the image in border mode, does not widen
the window. When the window of some channel is wider than 8 columns or taller
than 4 rows, the quad is looked up and sampled one pixel at a time, as four
records, and its output is unchanged. Tiles outside the image are never
read. The records of a quad share its sequence number, and the quad retires
with its last record.

Each half has a recent-tile table of 16 entries. The lookup completes one
quad per clock and half while it needs at most one directory lookup in that
half, and it issues the lookups of the next quad in a half while the current
one completes. A quad that needs more lookups takes one clock per lookup.

14.6 Replacement
----------------

Every slot keeps the raster position (output line and quad column) of its last
touch. Demand lookups and table write-backs touch a slot with the position of
the quad being looked up, which is position 0 until the first demand lookup of
the frame. Prefetch allocations and prefetch hits touch it with the same
column PREFETCH.LEAD lines further down (the line saturates at 4,095), because
the prefetched tile is first needed about that many lines later, and it would
otherwise age before demand reaches it. A touch is recent when it lies at or
after the same column of the previous line, so a tile that demand has passed
in the current line without using it is no longer recent. The victim is the
first invalid way, otherwise the eligible way with the oldest touch, the
lowest way on a tie. When every eligible way is recent, the set holds more
live tiles than ways, and the way allocated last in the set is taken if it is
eligible and not PREFETCHED, so the older residents stay. A prefetch miss is
dropped when its victim would be a recent valid way, so that a prefetch never
displaces a live tile. Prefetches are refused while 384 slots are PREFETCHED.
Before the first demand lookup of a frame no slot is live yet, and the limit
is then 768 slots, so that the prefetch in the blanking can cover the first
lines of a frame at full size.

14.7 Sampling
-------------

The sampler takes records in order and reads the store once the record's
ticket is outside the in-flight window. It waits one clock for each clock in
which a fill writes a half that the record reads, and for each debug read of
the store. The error flag of an output pixel is set when any of the four
texels of any channel that the filter reads comes from a tile whose fill
failed. A texel outside the image in border mode does not set it, and an
out-of-range pixel never has it set. A debug read of store plane 3 returns
zero. A directory readback reflects every update up to the clock before its
response.

14.8 Scan-ahead prefetch
------------------------

Each eye has a scan-ahead generator that walks the output raster ahead of the
demand path at the granularity of probes. For every probe it computes a box of
source texels, requests the header sectors and then the tiles under the box,
and so fills the cache before the demand lookup of the first quad that needs
them. Prefetches change only which tiles are resident and when, and never an
output pixel.

14.8.1 Probes and boxes
~~~~~~~~~~~~~~~~~~~~~~~

Probe (k, y) stands for output pixels 8k to 8k + 7 of active line y, with k
from 0 to ceil(DISP_HACT / 2) - 1. Let (sx0, sy0) be the ideal source position
of section 8.1 at output point (8k, y) and (sx1, sy1) the position at
(8k + 8, y), both under the pose that the walk uses for line y (section
14.8.3). For each axis the mesh bounds m_lo and m_hi are the smallest and
largest offset of that axis, in pixels (the vertex value divided by 64), over
the three channels, the vertex rows I and I + 1 and the vertex columns J0 to
J1, where I = floor(y / ch), J0 = floor(8k / cw) and
J1 = min(64, floor((8k + 7) / cw) + 1). With the mesh disabled both bounds are
0.

The box of the probe is the texel range given in the following table, for the
x axis. The y axis is formed in the same way.

============ =================================================================
Bound        Value
============ =================================================================
low          floor(min(sx0, sx1) + m_lo) - 1
high         floor(max(sx0, sx1) + m_hi) + 2
============ =================================================================

The segment between the two points holds the image of every pixel of the
probe because W does not change sign on it, so the box covers the probe
spacing, every channel, the bilinear footprint (the second texel of a pair)
and one texel of margin on each side. The generator evaluates the box with
coarse arithmetic (a reciprocal of about 18 bits), whose error in a bound is
below half a texel, so the margin covers it. Positions beyond 16,384 pixels
from the origin are saturated before the bounds are formed.

In clamp mode both bounds of each axis are clamped to the image (0 to Ws - 1,
0 to Hs - 1). In border mode the box is intersected with the image and can be
empty. The tiles of the probe are the tiles that hold a texel of the box. A
probe requests nothing when W < 2^28 at either end of its segment, or when
its box spans more than 8 tile columns or 8 tile rows. Within the geometry
envelope of section 16.1 that happens only when the lens mesh parts two
channels by more than about 40 pixels. Because the box is the union of the
three channels, a large chromatic spread also requests tiles that lie between
the channels and that no channel reads.

A testbench can check the box from outside as follows. Every tile that holds
a texel of the box shrunk by one texel on each side is requested for the
probe or dropped as a duplicate, and every tile requested for the probe holds
a texel of the box grown by one texel on each side.

14.8.2 Requests
~~~~~~~~~~~~~~~

The tiles of a probe pass two duplicate filters before they are requested.

* Line filter. A tile that lay in the box computed for probe (k, y - 1) is
  dropped when line y - 1 was walked immediately before line y, with no
  restart or skip in between.
* Recent filter. Each directory half keeps the last 32 tiles that it
  accepted as walk lookups (retries excluded), and a tile among them, or
  among the up to two requests of the half that wait to be offered, is
  dropped.

A prefetch lookup that the directory takes and then ends without a hit, a
merge or an allocation (section 14.6) is reported back on tile_drop of its
half, with its tile and the newest pin of its set (drop_seq, the largest pin
of a way of the set with PIN_VALID set, or 0 when there is none). A half
reports its drops in the order in which it accepted the lookups, and it
reports each drop before it has accepted 8 further prefetch lookups, counting
those of the clock of the report. The generator matches a report to the
oldest lookup that holds its tile among the last 8 that the half accepted up
to and including the clock of the report, leaving out the lookup of the
previous report of the half and every lookup before it.

Each half keeps the reports in a retry buffer of 4 entries, each with the
tile, the pin and the offset of the probe that requested the tile (y 4
DISP_HACT + 8k for probe (k, y)). In the rules below, D is the demand
position of section 14.8.3 in the clock, which counts the quads accepted in
earlier clocks, and R is the retire count of section 17.3 in the clock
before. The rules of the retry buffer are listed in the following table.

======================== ======================================================
Event                    Rule
======================== ======================================================
Drop report              The report enters the buffer at the end of the next
                         clock if its lookup came from the walk, was accepted
                         after the last flush, abort, restart or skip, and has
                         a probe offset above D. A full buffer first discards
                         its oldest entry, which counts once in PF_RETRY_LOST
Report of a retry        The report is ignored, so a tile dropped twice is
                         left to the demand path
Retry due                An entry is due while R is above its pin, so every
                         way pinned at the drop has become evictable
Port free                At the end of a clock of a running frame in which the
                         tile port of the half offers nothing or has its
                         request taken, the oldest due entry leaves the buffer
                         and is offered from the next clock
Demand at the probe      An entry whose probe offset is at or below D leaves
                         the buffer without a count, so no entry is put on the
                         port once D has reached its probe
Flush, abort, restart    The buffer is emptied at the end of the clock, no
or skip of the walk      entry moves to the port in that clock, and later
                         reports of lookups accepted up to that clock are
                         ignored
======================== ======================================================

A retry passes neither duplicate filter and does not enter the recent filter.
It goes ahead of the walk's next request of its half, so requests of one
half follow the walk order except that a retry can stand between any two of
them. A retry on the port holds valid and its tile stable until ready like
any other request, also across a restart, a skip or demand reaching its
probe, and a flush or an abort withdraws it. A retry that the directory
accepts counts once in PF_LOOKUPS and once in PF_RETRIES.

A tile is retried at most once for each walk lookup of it that is dropped,
so a tile that the walk requests once is offered at most twice. The walk
itself can request a tile again once the tile has left the recent filter.
The drop of that later lookup makes an entry of its own, with its own probe
offset, whether an earlier entry of the tile is still in the buffer or has
left it unoffered (lost, or reached by demand).

Every tile dropped by a filter counts once in PF_DUPLICATES, and every
prefetch lookup that the directory accepts (tile_valid and tile_ready high)
counts once in PF_LOOKUPS. PF_LOOKUPS, PF_RETRIES and PF_RETRY_LOST can
count two in one clock, and PF_DUPLICATES up to 15, with the rest counted in
later clocks.

Before the first tile of a probe is offered, the generator sends the header
cache every header sector of the probe's tiles that passed the line filter,
except a sector among the last 16 sectors that it sent. A tile request is
therefore preceded, in an earlier clock of the same frame, by a header prefetch
that names a tile of its sector. The header port and both tile ports hold valid
and the position stable until ready, except that an abort or a flush clears
them. A request still waiting when the eye's frame ends stays offered until it
is taken or cleared. The directory takes no prefetch outside a running frame,
so a tile request then waits for the next flush, which clears it. New probes
start only in a running frame. Tile (tx, ty) is offered to half tx mod 2.
Requests of one half follow the walk order, probe by probe, and the order
within a probe and between the halves is free.

14.8.3 Walk, lead and pose
~~~~~~~~~~~~~~~~~~~~~~~~~~

Positions are compared as pixel offsets y 4 DISP_HACT + x. The walk position
is the next probe (k, y) to evaluate, at offset y 4 DISP_HACT + 8k. The demand
position D is 4 DISP_HACT line + 4 qx + 4 after the cache accepts quad
(line, qx) of the frame, and 0 after the flush. LEAD is PREFETCH.LEAD of the
active set.

The rules of the walk are listed in the following table.

================= =============================================================
Event             Rule
================= =============================================================
Flush             The walk position becomes (0, 0), the filters are emptied
                  and every request is withdrawn. The walk starts at once,
                  during the vertical blanking, and does not wait for a latch.
Lead              Probe (k, y) is evaluated only while its offset is below
                  D + LEAD 4 DISP_HACT. In steady state the walk stays at this
                  bound, which is at least 2,048 pixels ahead of the demand
                  position whenever LEAD 4 DISP_HACT >= 2,048.
Cap               A tile request waits while tile_ready is low, and the walk
                  behind it stops. The directory holds tile_ready low while
                  the PREFETCHED slots are at the cap of section 14.6 (768
                  before the frame's first demand lookup, 384 after it), so
                  the walk pauses at the cap.
Rate              At most one probe per core clock (8 output pixels), twice
                  the rate at which the demand path takes pixels.
Pose              A probe of line y uses entry floor(y / 32) mod 2 of the
                  latched pose table when slice floor(y / 32) is latched, and
                  the committed pose of the mailbox otherwise.
Pose commit       In the clock after a POSE_COMMIT write, if the walk position
                  is at or beyond line 32 n, it moves back to (0, 32 n), where
                  n is the number of slices latched, counting a latch whose
                  latch cycle was the clock of the write. A walk position
                  before that line is kept.
Skip forward      When D passes the walk position, the walk moves to the
                  first probe at or after D. Skipped probes are never walked.
Mesh rows         A probe waits until its mesh cell row is resident. A probe
                  whose cell row the coordinate generator has released
                  requests nothing.
Abort             No request is offered from the clock after abort rises
                  until the next flush, and an offered request is withdrawn.
LEAD of 0         The generator makes no request in the frame.
End of frame      The walk stops after probe (ceil(DISP_HACT / 2) - 1,
                  DISP_VACT - 1).
================= =============================================================

A restart, a skip or a new frame leaves the walk behind its lead bound. It
then regains the bound at up to 8 pixels per clock against the 4 pixels per
clock of the demand path. Probes evaluated before a restart or a skip still
complete their requests, in walk order, ahead of the probes after it.

The ports of the generator (pa_scan_ahead) are listed in the following table.
The interfaces are those of the eye's units.

================= ====== ======================================================
Port              Dir    Description
================= ====== ======================================================
frame             in     frame interface (flush, run, abort)
slices_latched    in     slices latched in the frame, from the frame control
cfg, disp         in     active configuration and display timing
slice_latch       in     latch pulse and slice number from the register file,
latch_slice              in the clock in which the pose table has taken it
pose              in     latched pose table, entry s mod 2 for slice s
pose_committed    in     committed pose of the mailbox
pose_commit       in     pulse in the clock after a POSE_COMMIT write
mesh              both   scan port of the mesh row buffer
mesh_release      in     lowest cell row still held by the coordinate generator
demand            in     quad stream into the cache (valid, ready, line, qx)
retire            in     retire count of the sampler (section 17.3)
pref              both   tile prefetches and drop reports per half, header
                         prefetches
cnt_pf_lookup     out    prefetch lookups accepted in the previous clock
cnt_pf_duplicate  out    tiles dropped by the filters, registered and paced
                         at up to 15 a clock
cnt_pf_retry      out    retries accepted in the previous clock
cnt_pf_retry_lost out    entries discarded from a full retry buffer in the
                         previous clock
================= ====== ======================================================

15. Requests That Meet
======================

The outcome of two requests that meet on one address or resource is given in
the following table.

================================================= =============================================
Requests                                          Outcome
================================================= =============================================
APB COMMIT write and the shadow swap              section 6.2
APB POSE_COMMIT write and the slice latch         section 6.3, the commit belongs to the next
                                                  slice
IRQ_STATUS clear and a new event, same clock      the bit stays set
CNT_CLEAR and an increment, same clock            the counter reads zero
Demand and prefetch lookups, same tile            demand is allocated first, the prefetch
                                                  merges onto it
Demand and prefetch lookups, same set             demand is allocated first, the prefetch
                                                  is held one clock in the read stage
Fill write and sampler read on one bank           the fill writes, the sampler waits one clock
Debug read of the store and sampler read          the debug read takes one clock, the sampler
                                                  waits one clock
Debug read and fill write on one bank             the fill writes, the debug read waits
Debug read of a header cache line and the fill    the read sees the line as before the fill
of its sector, same clock                         (pending, result zero)
Debug read of the header cache and header         the lookups wait for the read, at most
lookups                                           two clocks
Responses of different IDs                        any order and interleave, free
Tile fills of one eye                             complete in ticket order
================================================= =============================================

16. Envelopes
=============

16.1 Geometry
-------------

The engine maps one quad per core clock when, in every channel, the source
step between neighbouring output pixels is at most 2 texels across and at most
0.67 texels down. Then each channel window of a quad is at most 8 columns by
4 rows and touches at most 2 x 2 tiles. A quad outside this envelope takes
extra clocks and its output is still exact. Roll up to 10 degrees at scale 0.8
gives a step of 1.23 across and 0.22 down.

16.2 Pose change
----------------

The engine is specified not to underflow at full size and 96 Hz, with all-raw
tiles and AXI latency of 150 ns to 1 us, for roll up to 10 degrees and scale 0.8
to 1.3, when every slice's latched pose either was committed at least 4 line
times and at least 13.5 us before its latch, or displaces every source
position of the slice's first 4 lines by at most 8 texels from the pose
that was committed at the earlier of the two bounds. The two bounds agree at
full size. The time bound
applies on its own at shorter lines, because the fetch of a new tile row is
limited by memory latency and port rate and not by the line time.

16.3 Fetch amplification
------------------------

The fetch amplification of one frame of one eye is the number of bytes read
by the eye's tile data and header reads whose address is accepted between the
frame's start and the next frame start, divided by the stored size of the
frame's footprint. The footprint is the set of distinct tiles that hold a
texel read by the bilinear filter of section 9 for any channel of any pixel of
the frame that is not out of range. All four texels of a pixel count, whatever
their weights, and in clamp mode they count after the clamp. In border mode a
texel outside the image counts for no tile. The stored size of a tile is 32
bytes times the sector count in its header. Mesh, layer and debug reads are
not counted.

Under the conditions of section 16.2, with the lens mesh disabled and steady
head motion (each slice's pose continues the motion of the slice before it),
the amplification of every frame is at most 1.15, except where the most live
tiles share one cache set (section 17.7). At roll -8 degrees and scale 0.8 a
full-size frame reads up to 1.17 times its footprint at PREFETCH.LEAD 4,
because tiles of the crowded sets are replaced before demand reaches them, and
at PREFETCH.LEAD 2 it reads 1.02 times its footprint. With a lens mesh whose
channels part beyond the limit of section 16.4, tiles can be fetched again
within a frame, and the amplification is not bounded. Neither is it bounded in
a frame where a pose step moves the source window back over rows that the
frame has already read, because the tiles of those rows have been replaced by
then and are read again.

The smallest lead at which the envelope of sections 16.2 and 16.3 holds is
PREFETCH.LEAD 4, the reset value. PREFETCH.LEAD 1 underflows at full size
where a new tile row enters at roll 0 and scale 0.8, and leads of 2 and 3
lines are not specified. With PREFETCH.LEAD 0 the prefetcher requests nothing
and its counters stay at zero, every tile is fetched on demand, and frames are
expected to underflow within their first lines.

16.4 Chromatic spread
---------------------

A lens mesh that parts the channels vertically keeps a tile resident from the
first channel's use to the last, and the prefetch lead keeps the next tile rows
resident on top of that. Near the top and bottom of the frame the live tiles
of a cache half therefore grow with the vertical distance between the red and
blue source positions of an output pixel. The engine is specified not to
underflow under the conditions of section 16.2 while that separation stays
within the limit given in the following table.

===================================== =========================================
Quantity                              Value
===================================== =========================================
Vertical red-to-blue separation       at most 5.75 source pixels at the top and
                                      bottom of the output's center column
Lens mesh                             radial, 40 source pixels per axis at the
                                      corners, separation twice as large at
                                      the corners
Tightest pose                         roll 0, scale 1.0
Prefetch lead                         PREFETCH.LEAD 4, plus the 2,048 pixels
                                      of the sample queue
Live tiles of the fuller half         510 of 512 at the limit, 522 at 6.00
                                      source pixels
===================================== =========================================

At roll 0 and scale 1.0 every line advances one source row over the whole
width of the source, a tile row holds 192 tiles of a half, and the first and
last lines read the source near its edges, where the separation is largest.
At scale 0.8 those lines fall outside the source and clamp to its border row,
and at scale 1.2 and above a tile row holds at most 160 tiles of a half, so
three rows fit.

Beyond the limit the tile rows that are live at a tile-row change exceed the
512 slots of a half. Tiles are then fetched again at every tile-row change,
and the eye can underflow once the refetches exceed the port rate. A mesh of
another shape or another lead is checked against the capacity in the same way (section 17.7).

The figures are measured by ``make occupancy``. The release cases confirm
them at full size, three frames per eye, and the results are listed in the
following table.

=================== ========================================= ====================
Release case        Pose and separation                       Outcome
=================== ========================================= ====================
release_lens_limit  roll +10 scale 0.8 and roll -10 scale     no underflow
                    1.3, 5.75 pixels
release_lens_roll0  roll 0 scale 1.0, 5.75 pixels (eye 0)     no underflow
release_lens_roll0  roll 0 scale 1.0, 8 pixels (eye 1)        underflow in every
                                                              frame
release_lens        roll 7 scale 1.1 and roll -10 scale 0.8,  underflow in every
                    15 pixels                                 frame
=================== ========================================= ====================

17. Tile Cache Protocol
=======================

The tile cache of an eye holds 1,024 decompressed tiles in two directory
halves of 512 slots. Half h holds the tiles whose column has parity h. Each
half is 8-way set-associative with 64 sets and has its own lookup pipeline.
The two halves share the ticket counter and the fill path. A slot holds one
tile, its state, its fill ticket, a pin, a HELD bit, a PREFETCHED bit and
replacement state.

17.1 Slot states
----------------

The states of a slot and their transitions are listed in the following
table.

========= ================================================== ========
From      Event                                              To
========= ================================================== ========
invalid   allocated by a demand or prefetch miss             pending
valid     chosen as victim                                   pending
error     chosen as victim                                   pending
pending   its ticket completes with data                     valid
pending   its ticket completes after a header or data error  error
any       frame flush                                        invalid
========= ================================================== ========

A way is eligible as a victim when it is invalid, or when it is not pending,
its HELD bit is clear and it is not pinned. The way hit by the previous write
stage of the half is never eligible. Only an allocation changes a slot's tile,
and a slot is never allocated while a queued quad, a table entry or a fill
still refers to it.

17.2 Lookup pipeline
--------------------

Each half takes one request per clock through four stages, which are listed
in the following table.

======== =====================================================================
Stage    Work
======== =====================================================================
Issue    recent-tile table probe for demand references, then one request is
         chosen: a replayed request first, then demand, then debug, then
         prefetch
Select   the set of the request is selected and registered together with
         every write to that set in the same clock
Read     the tag of the request is matched against the registered set and a
         victim is chosen among the eligible ways
Write    the request is compared with the result of the previous write stage,
         decided and written
======== =====================================================================

The registered set equals the directory at the start of the read stage. The
write of the same clock is the only allocation or pin that the read stage
cannot see, so the read stage leaves out of the victim choice the way that
the write stage hits in the same set. When the write stage allocates in the
set of the request in the read stage, for another tile, that request stays
in the read stage for one more clock, in which its registered set takes the
allocation and the write stage is idle. The write stage keeps the result of
the previous write (set, tag, way, allocation and ticket) and decides by the
first case that applies in the following table.

================================================== ===========================
Case                                               Outcome
================================================== ===========================
Same tile as the previous allocation               merge onto its slot and
                                                   ticket
Tile present in the set as read                    hit, with the slot's
                                                   ticket if pending
Miss, eligible way, fill queue has room            allocate the victim, next
                                                   ticket
Demand miss, no eligible way or no room            replay and stall
                                                   write-back
Prefetch miss, no eligible way, no room or at cap  dropped
Prefetch miss, victim recent (section 14.6)        dropped
================================================== ===========================

Each half queues its allocations in a fill queue of 4 entries. A half takes
a prefetch lookup only while that queue has room for it and for every request
queued ahead of it in the half, and while the PREFETCHED slots are below the
limit of section 14.6 (768 until the first demand lookup of the frame, 384
after it). A prefetch miss therefore never finds the fill queue full, and
it is dropped only when the set has no eligible way that is not recent or
when prefetch allocations ahead of it reached the limit.

A replayed request is selected again in the next clock, and every request
behind it in the half is selected again after it, so requests leave the
write stage in order. A merge applies to demand and prefetch alike. A demand
request that merges onto a prefetch allocation pins the slot and clears
PREFETCHED, and a prefetch that merges onto any allocation is complete. A
request for the tile of the previous allocation is not held, because its
registered set does not yet hold that allocation and the merge resolves it.

An allocation writes the whole entry. A demand hit or merge writes only the
pin, PIN_VALID, HELD and PREFETCHED fields. A demand request sets the pin to
its quad's sequence number and sets PIN_VALID and HELD. A prefetch
allocation sets PREFETCHED and leaves the slot unpinned.

A dropped prefetch is reported in the clock after its write stage, which is
at least 4 clocks after the half accepted the lookup. Its drop_seq is the
newest pin of the set as the directory holds it in the clock of the write
stage. The read stage forms the first two levels of that maximum from the
registered set, and the write stage adds the pins that the previous write
stage and a table write-back wrote in the read clock. No allocation in the
set can fall in that clock, because the request would then have merged or
been held.

17.3 Pins and retire
--------------------

Quad sequence numbers count the quads of a frame from 0 in 22 bits, and the
retire count is the number of quads whose last record has read the store. A
slot is pinned while PIN_VALID is set and its pin is not below the retire
count. Pins are written by the write stage and by table write-backs, and a
pin never decreases within a frame. The frame flush clears every pin, so the
comparison never wraps.

A quad can be stalled only by ways pinned by itself or by later quads, since
earlier quads retire. Progress therefore requires that the quads from the
oldest one with an unresolved reference to the newest one issued use at most
8 tiles of one set. The issue stage stops while a request replays, so this
run of quads is short. Over the occupancy sweep of section 17.7, runs of 32
output pixels taken every 16 pixels use at most 4 tiles of one set. A run
that needs more stalls the lookup until the underflow abort, without wrong
data.

17.4 Recent-tile table and HELD
-------------------------------

Each half keeps a table of 16 recently used tiles with their slot, newest
ticket and newest sequence number. A demand reference that hits the table
takes the slot from it and makes its own quad the entry's newest user. A
reference that misses takes an entry when its request is issued. The entry
waits for the directory answer, and every later reference to the tile takes
the slot from that answer. A waiting entry is never replaced, so one lookup
per tile is in flight, and pins only grow.

The write of the request sets HELD on the slot. An entry that leaves the
table writes back, in one write, its newest sequence number as the pin with
PIN_VALID, and clears HELD. While a demand request replays for lack of an
eligible way, the half writes back one ready entry per clock that the
stalled quad does not use. The frame flush clears the table without write
backs.

17.5 Fill tickets
-----------------

Every allocation takes the next ticket from a 16-bit counter, half 0 first
when both halves allocate in one clock. Fills complete strictly in ticket
order, and at most 1,024 tickets are in flight (one per pending slot). The
fill ring hands out its 48 entries with its own pointer in ticket order,
because 65,536 is not a multiple of 48.

A record carries the newest in-flight ticket among its tiles. Ticket a is
newer than ticket b when (a - completed) mod 65,536 is larger. With next the
next ticket to be issued, a record is ready when its ticket t lies outside
the in-flight window.

.. code-block:: none

   ready = ((t - completed) mod 65,536) >= ((next - completed) mod 65,536)

After a wrap, a completed ticket can re-enter the window. The record then
waits until the fills in flight at that time complete, never longer, and its
data stays correct. With 16-bit tickets this needs 64,512 fills during one
record's stay in the sample queue.

17.6 Flush and abort
--------------------

At an abort the sample queue and the directory request queues are discarded,
fill responses that arrive afterwards are dropped and the fill ring releases
nothing more. The flush that follows waits until no read of any client is in
flight (section 6.1). It sets every slot invalid with its pin, HELD and
PREFETCHED cleared, clears the recent-tile table, sets the ticket counter, the
completed count and the ring pointers to 0 and empties the header cache. A
header sector with a waiting fill is not replaced.

17.7 Set index and occupancy
----------------------------

Within a half the set of tile (tx, ty) is (floor(tx / 2) + ty) mod 64. The
column pair floor(tx / 2) is taken because a half holds only one column
parity. The row is added because in clamp mode the part of a line beyond the
source edge collapses onto the border tile column, and a column-only index puts
the rows of that column into one set. The two tiles of a channel window in
one half (one column, two rows) always fall in different sets, so a quad holds
at most 3 ways of a set.

``make occupancy`` counts the tiles live in each set between the sampler's
position and a point 4 lines and 2,048 pixels ahead of it, in clamp mode. It
sweeps output and source 3072 x 3072, roll -10 to +10 degrees in steps of 0.5,
scale 0.8 to 1.3 in steps of 0.1, and 8 consecutive sampler lines at 5 places
in the frame at steps of 512 pixels. The sweep runs once with the identity
mesh, which is the target condition, and once with a lens mesh, a barrel of 40
pixels at the corner with R and B scaled by +0.5 % and -0.5 % about the
center. The check passes when the index above holds at most 8 live tiles per
set with the identity mesh and every 32-pixel run of the lookup holds at most
8 tiles of one set (section 17.3). It reports the worst set per scale for each
candidate index, the live tiles of the fuller half, the worst set per roll for
the index above and the number of poses (of 246 per mesh) whose worst set
exceeds 8 ways.

The candidates are functions of the column pair p = floor(tx / 2) and the row
r, taken mod 64: (a) p, (b) p + r, (c) p - r, (d) p + 2r, (e) p + floor(r / 2),
(f) 3p + r and (g) p + 3r. Index (b) is the one above. The worst set over roll
with the identity mesh is given in the following table.

===== ==== ==== ==== ==== ==== ==== ==== =========
Scale (a)  (b)  (c)  (d)  (e)  (f)  (g)  Half
===== ==== ==== ==== ==== ==== ==== ==== =========
0.8   18   10   10   12   10   10   64   392
0.9   14   10   10   12   10   10   64   384
1.0   11   10   10   11   10   10   64   384
1.1   8    9    9    10   8    9    58   350
1.2   6    8    8    8    7    8    53   322
1.3   6    8    8    8    6    8    49   296
Over  63   29   30   40   24   35   54
===== ==== ==== ==== ==== ==== ==== ==== =========

The worst set over roll with the lens mesh is given in the following table.

===== ==== ==== ==== ==== ==== ==== ==== =========
Scale (a)  (b)  (c)  (d)  (e)  (f)  (g)  Half
===== ==== ==== ==== ==== ==== ==== ==== =========
0.8   22   16   16   18   14   16   64   620
0.9   16   15   15   17   14   14   64   575
1.0   14   13   13   15   13   11   64   531
1.1   13   14   15   16   13   14   59   633
1.2   12   14   14   16   14   13   54   548
1.3   12   12   12   14   12   11   50   482
Over  246  245  245  245  243  228  246
===== ==== ==== ==== ==== ==== ==== ==== =========

In both tables Half is the largest number of live tiles in one half of 512
slots and Over the number of poses whose worst set exceeds 8 ways. No
candidate fits 8 ways at scales 0.8 to 1.0. Index (e) has fewer poses over 8
ways, but it puts both tiles of a channel window into one set, so a quad could
hold 6 ways of a set, and (b) was kept. With the identity mesh (b) holds up to
10 live tiles in a set at roll -9 to -6 degrees and up to 9 at roll +9.5 and
+10 degrees, at scales 0.8 to 1.0, and ``make occupancy`` fails. There a set
collects a short diagonal run of the live band from each of the three blocks
of 64 column pairs. The runs of the lookup hold at most 4 tiles of one set.

With the lens mesh a half holds up to 633 live tiles for its 512 slots, at the
top and bottom of the frame where the chromatic spread adds tile rows, so no
index fits. This is a capacity limit of the cache. Replacement then evicts
tiles between their first and last channel's use and they are fetched again.
Data stays correct and the lookup is never blocked, because a victim is never
pinned, held or pending, replacement keeps the older residents of a crowded
set and progress depends only on the bound of section 17.3. The refetches do
cost port bandwidth, and the eye underflows once they exceed the port rate,
so the separation is limited (section 16.4). A set over 8 ways with the
identity mesh costs refetches in that set alone.

``make occupancy`` then sweeps the capacity of a half under the lens mesh
that the reference model's case builder writes for ``mesh E lens A S``, with
A = 0.013 (40 source pixels at the corners). Red and blue part vertically by
3,072 A S source pixels at the top and bottom of the center column. Every
pixel of every line is mapped for all three channels, and the live tiles of
each half are counted from every 512-pixel step of the sampler to 4 lines and
2,048 pixels ahead of it. The sweep covers roll -10 to +10 degrees in steps of
2.5, scale 0.8 to 1.3 in steps of 0.1 and the tabled separations, and then
steps of 0.25 pixels above the largest tabled separation at which every pose
fits 512 slots. It reports that separation as the limit and does not change
the exit status. The live tiles of the fuller half, worst over roll, are given
in the following table.

========== ====== ===== ===== ===== ===== ===== ===== ===================
Separation S      0.8   0.9   1.0   1.1   1.2   1.3   Worst pose
========== ====== ===== ===== ===== ===== ===== ===== ===================
0.00       0.0000 389   384   384   356   326   302   roll -10, scale 0.8
2.00       0.0501 406   389   386   359   338   309   roll -10, scale 0.8
4.00       0.1002 424   421   460   421   391   361   roll 0, scale 1.0
5.00       0.1252 440   447   491   468   419   386   roll 0, scale 1.0
5.25       0.1315 450   458   500   476   426   392   roll 0, scale 1.0
5.50       0.1377 458   469   506   480   433   397   roll 0, scale 1.0
5.75       0.1440 471   483   510   485   441   403   roll 0, scale 1.0
6.00       0.1502 474   489   522   490   449   409   roll 0, scale 1.0
8.00       0.2003 508   527   572   548   501   458   roll 0, scale 1.0
10.00      0.2504 537   575   621   597   554   508   roll 0, scale 1.0
15.00      0.3756 600   652   771   759   695   637   roll 0, scale 1.0
========== ====== ===== ===== ===== ===== ===== ===== ===================

Separation is in source pixels and the scale columns give the live tiles of
the fuller half. From 4 pixels up the worst window lies within 70 lines of the
top or bottom of the frame. The largest separation that fits is the limit of
section 16.4, and the mesh with S = 0.375 (15 source pixels) is beyond it at
every scale.

17.8 Model checking
-------------------

The slot protocol was checked with two Murphi models, which ``make model``
builds and runs. A message-level model covers lookup, prefetch, the fill
path with header and data errors and responses in any order, the fill ring,
ticket wrap, retire, eviction, flush and abort. A clock-level model covers
one half's lookup pipeline with its table, the hold in the read stage,
replay, merge, pin and HELD writes and write-backs. Both check ownership,
data, fill order and progress, and both end with no error. Their sizes and
results are given in the following table.

=============== ============================================== ========= ========
Model           Size                                           States    Run time
=============== ============================================== ========= ========
Message level   1 set x 2 ways, 3 tags, 3 records, ring of 2,  649,118   28 s
                tickets modulo 3
Lookup pipeline 1 set x 2 ways, 3 tags, 2 quads, table of 2,   3,724,963 673 s
                ring of 2
=============== ============================================== ========= ========

The message model keeps one set, because two sets did not finish within 10
minutes. Neither model covers replacement order (any eligible way is tried),
AXI IDs and beats, the decoder or the store banks. The pipeline model leaves
out read errors, abort and debug reads, and its inputs keep to the progress
bound of section 17.3. The pipeline model chooses the victim in the write
stage from the set as read, leaving out the way of the previous hit. The RTL
makes the same choice one clock earlier in the read stage, leaving out the
way that the concurrent write stage hits, which is the same way, so the model
still describes the pipeline. The model's read stage reads the directory
itself, where the RTL reads its registered set, which the bound checker
asserts equal to the directory in every clock. The pipeline model keeps 2
queued quads, because with 3 it passed 7.4 million states without error in
27 minutes and did not finish. The set index does not enter the models,
because they keep one set.

Each trace that the models found while these rules were settled is kept as a
directed test case, with the rule that it led to, as listed in the following
table.

================================== ===========================================
Case                               Rule
================================== ===========================================
stale_directory_read               compare with the previous write stage
hit_on_replaced_way                hold a request behind an allocation in its set
younger_quad_takes_last_way        progress bound on the lookup run
table_writeback_pin_regression     table entry taken at issue
stale_ticket_after_wrap            ready test by in-flight window
ring_entry_across_ticket_wrap      fill ring keeps its own pointer
flush_with_read_in_flight          flush waits for reads in flight
stall_without_table_writeback      stall write-back of unused entries
================================== ===========================================

18. Reduced Configuration
=========================

A reduced build of the block is selected at build time with the define
PA_REDUCED. It has the same ports, register map and behaviour, with smaller
caches and a narrower largest frame, so that its cache units can be laid out
and its top can be simulated at gate level. A frame that fits the reduced
build, as given below, behaves exactly as this specification states.

18.1 Capacities
---------------

Every value that differs from the full-size build is listed in the following
table. Register fields keep their full width.

========================================= ==================== ====================
Quantity                                  Full size            Reduced
========================================= ==================== ====================
Tile cache slots per eye                  1,024                128
Sets per directory half (8 ways)          64                   8
Set of tile (tx, ty) within its half      (floor(tx / 2) + ty) (floor(tx / 2) + ty)
                                          mod 64               mod 8
Slot number of way w of set s in half h   512 h + 8 s + w      64 h + 8 s + w
Store bank depth                          512 words            64 words
Fill tickets in flight                    at most 1,024        at most 128
PREFETCHED cap (section 14.6)             384                  48
PREFETCHED cap before the first demand    768                  96
lookup of a frame
Fill ring entries, tile reads in flight   48                   32
Tile data IDs (section 11)                0 to 47              0 to 31
Header cache lines                        128, 32 sets of 4    32, 8 sets of 4
                                          ways                 ways
Header cache set of a sector              floor(tx / 8) mod 32 floor(tx / 8) mod 8
Layer FIFO per layer (section 10.1.2)     384 quads            192 quads
Largest DISP_HACT                         1,023 quads          128 quads
========================================= ==================== ====================

In the reduced build AXI IDs 32 to 47 are never issued. The slot field of a
DIRECTORY or TILE_STORE debug address uses its low 7 bits (bits 6:0 of the
DIRECTORY address, bits 8:2 of the TILE_STORE address) and ignores the others,
and the plane stays in bits 13:12. The line field of a HDR_CACHE debug address
uses bits 4:0 and ignores bits 6:5, and the status select stays in bit 7.
Directory entries keep the layout of section 14.4.

The sample queue (512 quads) and the output FIFO (512 quads) keep their
full-size depths, because they cover memory latency in time, and that does not
shrink with the frame.

18.2 Frames that fit
--------------------

The frames that fit the reduced build are given in the following table.

========================= =====================================================
Quantity                  Range
========================= =====================================================
Output width              16 to 512 pixels (DISP_HACT 4 to 128)
Output height             as full size (DISP_VACT from 32, DISP_VACT + 3 <=
                          DISP_VTOT)
Source width and height   as full size (SRC_SIZE, multiples of 8 from 8 to
                          4,096)
Mesh cell width           8 pixels, the only value with 64 cw = 4 DISP_HACT
                          and cw >= 8, so the mesh can be enabled only at
                          DISP_HACT 128
Mesh cell height          DISP_VACT / 64, as full size
Visible layer row         at most 128 quads, so every row is one piece
                          (section 10.1.3)
========================= =====================================================

The layer budget of section 10.1.2 applies unchanged.

18.3 Envelope
-------------

No underflow envelope is specified for the reduced build, which exists for the
layout of its units and the gate-level test. Sections 16.2 to 16.4 give
full-size figures and do not apply to it. A frame that fits is exact, and it
can underflow.

The reduced build is tested on two cases. Both read a 256 x 256 source at
PREFETCH.LEAD 8, the smallest lead that gives 2,048 pixels on a 256-pixel line
(section 14.8.3), with AXI latency drawn uniformly from 150 ns to 1 us with
reordering and interleave. Eye 0 reads raw tiles. Eye 1 stores 30 % of its
tiles raw and the others in the smallest mode that holds them. Each pose
rotates by the roll in degrees and magnifies by the scale about the center of
the window, which it maps onto the center of the source moved by the shift in
source pixels. A pose holds from the slice named until the next, and the
poses of frame 1 are committed 4,400 core clocks before the latch of slice 0.

The frames of the two cases are given in the following table.

================= ======================== ================================ ==========================
Case              Window and timing        Eye 0                            Eye 1             
================= ======================== ================================ ==========================
counters_reduced  256 x 256, DISP_HACT 64, frame 0 roll 8, scale 0.8, and   frame 0 roll -7, scale
                  DISP_HTOT 65, DISP_VTOT  from slice 4 roll 7.5, scale     1.1, frame 1 roll 4,
                  284, LATCH_LEAD 130, two 0.8, shift (3, -2), frame 1      scale 0.8, shift (-5, 4)
                  frames                   roll -8, scale 1.3
counters_gates    256 x 32, DISP_HACT 64,  roll 8, scale 0.9, shift (2, -1) roll -6, scale 1.2, shift
                  DISP_HTOT 65, DISP_VTOT                                   (-3, 2)
                  60, LATCH_LEAD 130, one
                  frame
================= ======================== ================================ ==========================
