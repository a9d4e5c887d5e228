.. ============================================================================
.. test_plan.rst : tests, cover points, proofs and coverage measurement
.. ============================================================================

====================
Paita-LSR Test Plan
====================

1. Verification Structure
=========================

Paita-LSR is verified by the self-checking unit and top-level tests of
``make test``, listed in dv/tests.list and described in section 4, by the
proofs of ``make formal`` and the cache protocol models of ``make model``
(section 5), and by the mutants of ``make mutants`` (section 6). The unit
testbenches drive one unit or one cluster of units. The top-level testbench
drives the flat ports of pa_lsr_top through the AXI memory model, the panel
sinks and the CPU model, and compares every streamed frame with the
reference model. Every test runs with the concurrent assertions of the bound
checkers enabled. Further random seeds and repeats of some of these tests run
in ``make regress``, outside CI (section 4.7).

The features and corner cases that the tests must reach are stated as cover
points. Each cover point is an SVA cover property in a module named
pa_cover_*, which dv/checkers/pa_cover_*_binds.sv binds into the unit that
holds the signals. The cover modules join the checker lists that the tests
already compile, so a unit test and the top-level test count the same point.
A point is named by its module and label (for example
pa_cover_top.c_stall_50us). Most points watch a port, an interface or a FIFO
of a unit. The directory points watch the decision signals of one directory
half. The prefetch drop and retry are the named cover properties of the
scan-ahead checker, because the scan-ahead unit test compiles that checker
directly.

``make coverage`` reads the line, branch and cover-point counts of the last
``make test`` from the coverage database and fails when a limit of section 2
is missed or when a cover point of section 3 has not been hit. It takes
every name of the form module.label in this document as a cover point, so
the cover events of the proofs (section 5.2) are named by harness and label
in separate columns.

2. Coverage Measurement
=======================

2.1 Instrumentation
-------------------

The simulation models of ``make test`` are built with Verilator's
``--coverage-line`` and ``--coverage-user`` beside ``--assert``, so the coverage
comes from the same simulations and costs no second run. The Verilator
configuration dv/coverage/pa_coverage.vlt turns line and branch points off
for every file under dv/, so that only the RTL carries them. Cover properties
keep their points wherever they are written.

Each test writes its own data file, named by PA_COVERAGE_FILE, which the
test runner sets to build/test/NAME/coverage.dat. Tests that run side by
side therefore never write one file. A unit test run alone writes
build/unit/NAME/coverage.dat, and a top-level case run alone writes
coverage.dat in its output folder. ``PA_COVERAGE=0`` builds the models without
coverage, which the release runs use.

Code that runs once (constructors, coverage tables, static initialization)
is compiled at -O0 in every test model, because gcc spends more than ten
minutes at -O1 on the coverage table of an eye.

The cost of the instrumentation was measured by hand, outside the make
targets, on one unit test and one top-level case. Each was built once plain,
from the tree before the cover modules with slow code at -O1, and once
instrumented, and the two ran side by side on the same loaded 8-core
machine. The simulation times below are Verilator's own CPU seconds for the
run.

The measured cost is given in the following table.

============================== ============ ============ ==========
Run                            Plain        Instrumented Ratio
============================== ============ ============ ==========
unit-cache, simulation         7.5 s        15.5 s       2.06
unit-cache, line and branch    7.5 s        14.7 s       1.95
only
unit-cache, cover points only  7.5 s        9.2 s        1.22
top-reset_core, simulation     33.1 s       55.2 s       1.67
top-level model build          292 s        288 s        0.99
============================== ============ ============ ==========

The build times are CPU seconds of the whole build, without ccache. Without
the -O0 setting the instrumented top-level model took 1,007 CPU seconds.

2.2 Metrics
-----------

Line and branch coverage are Verilator's. A line point is a basic block, an
arm of an if ... else if chain or a case item. A branch point is either arm of
an if without an else-if and either arm of a conditional operator. Only points
in files under rtl/ count. A source position that appears in several models,
parameter sets or instances is one point, and it is hit when any test hits it.

The files are counted as follows.

========================= ==================================================
Files                     Counted
========================= ==================================================
rtl/ units and packages   every elaborated point, from every test
RAM wrappers              the behavioural branch from every test, the macro
                          mapping (built with SYNTHESIS) from unit-ram_map
Generate branches that    no points, because Verilator instruments only
no model elaborates       elaborated code (for example macro shapes that no
                          wrapper instance uses)
Testbenches, checkers,    not counted, turned off by pa_coverage.vlt
macro models under dv/
========================= ==================================================

The target is at least 90 % of the line points and at least 90 % of the branch
points of rtl/, after exclusions.

2.3 Exclusions
--------------

Every exclusion is one line of dv/coverage/exclusions.txt, holding the file,
a piece of its source text and the reason, separated by " | ". The text must
match exactly one line of the file, and the exclusion removes every line and
branch point of that line. ``make coverage`` fails on an exclusion whose text
matches no line or no point, so exclusions do not outlive their code. Only
code that no legal stimulus reaches is excluded.

2.4 Running
-----------

``make test`` must run first. ``make coverage`` then checks that every test of
dv/tests.list that runs a simulation left a complete data file, merges them
with ``verilator_coverage --write`` into build/coverage/merged.dat, and writes
the RTL points after exclusions to build/coverage/rtl.dat together with an
annotated source tree in build/coverage/annotate. It prints the line and
branch coverage per file and in total, Verilator's own summary of rtl.dat and
the count of every cover point named in section 3 with the tests that hit it.
It fails without a ``make test`` run, on a missing or unreadable data file,
below either limit and on a cover point that is missing or not hit. Verilator
writes the data file only when the simulation ends with $finish, so a test
whose testbench stops on $fatal leaves no file and fails ``make coverage``
even when it is listed as known failing.

3. Cover Points
===============

Every table below names the test that hits each point. Where more than one
test hits a point, the directed test is named first. Every test named was
checked against the per-test data of the make coverage run of section 7.

3.1 Tile format and fill path
-----------------------------

The decoder points take the mode of every tile that the decoder pops without
a header or read error, paired with the mode of the tile it popped before.
Constant, base-plus-residual (bpr) and raw tiles give nine pairs. The pair of
an incompressible (raw) tile followed by a constant tile is the corner case of
the requirements. The header points take a failed header sector read while
fills wait on the sector, which covers the header SLVERR with fills for the
same tile pending. The two read engine points are named cover properties of
the engine's checker. One is a request held because its ID still has a read
outstanding, and the other is all 48 tile IDs outstanding at once.

The points of the tile format and the fill path are listed in the following
table.

========================================== ========================================== ==========================
Cover point                                Case                                       Test
========================================== ========================================== ==========================
pa_cover_decomp.c_const_then_const         constant after constant                    unit-decomp
pa_cover_decomp.c_const_then_bpr           base-plus-residual after constant          unit-decomp
pa_cover_decomp.c_const_then_raw           raw after constant                         unit-decomp
pa_cover_decomp.c_bpr_then_const           constant after base-plus-residual          unit-decomp
pa_cover_decomp.c_bpr_then_bpr             base-plus-residual after itself            unit-decomp
pa_cover_decomp.c_bpr_then_raw             raw after base-plus-residual               unit-decomp
pa_cover_decomp.c_raw_then_const           incompressible tile, then constant         unit-decomp,
                                                                                      top-identity_modes
pa_cover_decomp.c_raw_then_bpr             base-plus-residual after raw               unit-decomp
pa_cover_decomp.c_raw_then_raw             raw after raw                              unit-decomp
pa_cover_hdr_cache.c_hdr_err_fill_waiting  header read error with a fill waiting on   unit-hdr_cache,
                                           the sector                                 top-err_header
pa_cover_hdr_cache.c_hdr_err_fills_merged  header read error with two or more fills   unit-hdr_cache,
                                           merged onto the sector                     top-err_header
pa_axi_rd_chk.c_busy_id_wait               request held on an outstanding ID          unit-axi_fill
pa_axi_rd_chk.c_all_tile_ids               every tile ID outstanding at once          unit-axi_fill
========================================== ========================================== ==========================

3.2 AXI error responses
-----------------------

The AXI points decode the client from the RID of an R beat by the ID pools of
the interface specification (section 11) and take the beat's RRESP, on
either eye.

The error points are listed in the following table.

======================================== ========================================== ==========================
Cover point                              Case                                       Test
======================================== ========================================== ==========================
pa_cover_top.c_axi_tile_slverr           SLVERR on tile data                        top-err_tile_data
pa_cover_top.c_axi_tile_decerr           DECERR on tile data                        top-err_tile_data
pa_cover_top.c_axi_hdr_slverr            SLVERR on a header sector                  top-err_header
pa_cover_top.c_axi_hdr_decerr            DECERR on a header sector                  top-err_header
pa_cover_top.c_axi_mesh_slverr           SLVERR on a mesh row                       top-err_mesh_rows
pa_cover_top.c_axi_mesh_decerr           DECERR on a mesh row                       top-err_mesh_rows
pa_cover_top.c_axi_layer_slverr          SLVERR on a layer row                      top-err_layer_rows
pa_cover_top.c_axi_layer_decerr          DECERR on a layer row                      top-err_layer_rows
pa_cover_top.c_axi_debug_slverr          SLVERR on a debug read                     top-err_tile_data
pa_cover_top.c_axi_debug_decerr          DECERR on a debug read                     top-err_tile_data
======================================== ========================================== ==========================

3.3 Tile cache
--------------

The directory points are counted in either half. A merge onto a pending fill
is a demand lookup that hits a slot whose fill has not completed, whether the
slot was allocated earlier or in the previous write-stage clock. A merge onto
an allocation is any lookup for the tile that the write stage allocated in the
previous clock. A replay is a demand miss without an eligible way or
fill-queue room, and a hold keeps a request in the read stage for one clock
while the write stage allocates in its set (interface specification, section
17.2). A forward point is a table write-back to the set of a prefetch or
demand lookup in the clock in which that set is selected, which the registered
set must take. It is on the same way when the read stage then hits or chooses
as victim the way written back, and on another way otherwise. A prefetch drop
is a prefetch lookup that the directory reports as dropped, and its retry is
an accepted offer of a reported tile (section 14.8). The border points take a
quad whose bilinear footprint reaches outside the source image in some
channel, in each border mode.

The points of the tile cache are listed in the following table.

======================================== ========================================== ==========================
Cover point                              Case                                       Test
======================================== ========================================== ==========================
pa_cover_cache.c_quad_four_tiles_each    quad whose three channel windows each      unit-cache
                                         need 2 x 2 tiles
pa_cover_dir_half.c_merge_pending_fill   demand merge onto a pending fill           unit-cache
pa_cover_dir_half.c_merge_allocation     merge onto the allocation of the previous  unit-cache, top-pose_sweep
                                         clock
pa_cover_dir_half.c_dir_replay           directory replay                           unit-cache, top-pose_sweep
pa_cover_dir_half.c_dir_hold             directory hold in the read stage           unit-cache
pa_cover_dir_half.c_forward_pf_same      write-back forwarded to a prefetch, on     unit-cache
                                         the way it settles on
pa_cover_dir_half.c_forward_pf_other     write-back forwarded to a prefetch, on     unit-cache
                                         another way
pa_cover_dir_half.c_forward_demand_same  write-back forwarded to a demand lookup,   unit-cache
                                         on the way it settles on
pa_cover_dir_half.c_forward_demand_other write-back forwarded to a demand lookup,   unit-cache
                                         on another way
pa_scan_ahead_chk.c_drop                 prefetch dropped by the directory          unit-scan_ahead_drops
pa_scan_ahead_chk.c_retry                dropped prefetch offered again and         unit-scan_ahead_drops
                                         accepted
pa_cover_cache.c_border_clamp            footprint outside the image, clamp         unit-cache, top-reset_core
pa_cover_cache.c_border_color            footprint outside the image, border color  unit-cache,
                                                                                    top-commit_sweep
======================================== ========================================== ==========================

3.4 Registers, frames and poses
-------------------------------

The register points follow the access-phase rules of the interface
specification (sections 6.2 and 6.3).

The points of the register file are listed in the following table.

======================================== ========================================== ==========================
Cover point                              Case                                       Test
======================================== ========================================== ==========================
pa_cover_regs_eye.c_commit_on_swap       COMMIT written in the swap cycle           unit-regs
pa_cover_regs_eye.c_pose_commit_on_latch POSE_COMMIT written in the latch cycle     unit-regs, top-pose_sweep
======================================== ========================================== ==========================

3.5 Compositing and dither
--------------------------

The layer points take a quad that the compositor accepts while at least one
layer covers it. The edges are those of the active area: quad column 0, the
last quad of a line, active line 0 and active line DISP_VACT - 1.

The points of the compositor are listed in the following table.

======================================== ========================================== ==========================
Cover point                              Case                                       Test
======================================== ========================================== ==========================
pa_cover_compositor.c_dither_10          quad written at 10-bit depth               unit-compositor
pa_cover_compositor.c_dither_8           quad written at 8-bit depth                unit-compositor,
                                                                                    top-commit_sweep
pa_cover_compositor.c_dither_6           quad written at 6-bit depth                unit-compositor,
                                                                                    top-commit_sweep
pa_cover_compositor.c_layers_overlap     two or more layers over one quad           unit-compositor,
                                                                                    top-layer_edges
pa_cover_eye.c_layer_left_edge           layer in quad column 0                     top-layer_edges
pa_cover_eye.c_layer_right_edge          layer in the last quad column              top-layer_edges
pa_cover_eye.c_layer_top_edge            layer in active line 0                     top-layer_edges
pa_cover_eye.c_layer_bottom_edge         layer in the last active line              top-layer_edges
======================================== ========================================== ==========================

3.6 Stalls and resets
---------------------

A stall is counted while an eye has reads outstanding and no R beat arrives.
50 us are 16,000 core clocks at 320 MHz. The reset points take a reset of one
domain while the other is out of reset and an eye is in a frame, and an APB
access phase in the first core clock after a reset of one domain alone ends.
The come-round point is a cover property of the output FIFO's property
checker, which names every entry by its frame epoch.

The points of stalls and resets are listed in the following table.

======================================== ========================================== ==========================
Cover point                              Case                                       Test
======================================== ========================================== ==========================
pa_cover_top.c_stall_50us                no R beat for 50 us with reads outstanding top-stall_underflow
pa_cover_out_fifo.c_out_fifo_underflow   output FIFO underflow                      unit-out_fifo,
                                                                                    top-stall_underflow
pa_out_fifo_prop_chk.c_number_come_round output FIFO entry read when its frame      unit-out_fifo
                                         number has come round
pa_cover_top.c_core_reset_mid_frame      core reset alone in a frame                top-reset_core
pa_cover_top.c_disp_reset_mid_frame      display reset alone in a frame             top-reset_disp
pa_cover_top.c_core_reset_first_access   access in the first clock after a core     top-reset_core
                                         reset
pa_cover_top.c_disp_reset_first_access   access in the first clock after a display  top-reset_disp
                                         reset
======================================== ========================================== ==========================

3.7 FIFOs
---------

Every FIFO has a full point and an empty point. A pa_fifo instance is full when
it is out of reset and flush and refuses a word, and it is empty when its last
word is read and none is written in the same clock. Instances that are
replicated per half or per layer share one pair of points. The fill ring is
full at 48 entries and empty when its last entry is popped. The layer FIFO is
full when the next read of a layer finds no room, and empty when the
compositor needs a quad of a layer that its FIFO does not hold. The output
FIFO is full when the core side finds no room, and empty when the display side
reads its last entry.

The event FIFO of the display timing is not listed. Its events are at least a
slice apart and the core reads it in every clock, so it never fills and it is
empty in every clock but the one after an event.

The FIFO points are listed in the following table.

============================================ ========================================== ======================
Cover point                                  FIFO                                       Test
============================================ ========================================== ======================
pa_cover_coord_gen.c_coord_fifo_full         coordinate generator output                top-reset_core
pa_cover_coord_gen.c_coord_fifo_empty                                                   unit-coord_gen
pa_cover_coord_gen.c_mesh_step_fifo_full     mesh walk steps                            unit-coord_gen
pa_cover_coord_gen.c_mesh_step_fifo_empty                                               unit-coord_gen
pa_cover_coord_gen.c_mesh_start_held         mesh walk line starts, held by step credit unit-coord_gen
pa_cover_coord_gen.c_mesh_start_fifo_empty                                              unit-coord_gen
pa_cover_eye.c_scan_fifo_full                scan-ahead tile requests                   top-reset_core
pa_cover_eye.c_scan_fifo_empty                                                          top-reset_core
pa_cover_fill_path.c_ar_fifo_full            AXI read addresses                         unit-axi_fill
pa_cover_fill_path.c_ar_fifo_empty                                                      unit-axi_fill
pa_cover_fill_path.c_fill_ring_full          fill ring                                  unit-axi_fill
pa_cover_fill_path.c_fill_ring_empty                                                    unit-axi_fill
pa_cover_hdr_cache.c_hdr_lookup_fifo_full    header lookups from the fill ring          unit-hdr_cache
pa_cover_hdr_cache.c_hdr_lookup_fifo_empty                                              unit-hdr_cache
pa_cover_hdr_cache.c_hdr_prefetch_fifo_full  header prefetches                          unit-hdr_cache
pa_cover_hdr_cache.c_hdr_prefetch_fifo_empty                                            unit-hdr_cache
pa_cover_hdr_cache.c_hdr_read_fifo_full      header sector reads                        unit-hdr_cache
pa_cover_hdr_cache.c_hdr_read_fifo_empty                                                unit-hdr_cache
pa_cover_hdr_cache.c_hdr_tile_fifo_full      tile reads after their header              unit-axi_fill
pa_cover_hdr_cache.c_hdr_tile_fifo_empty                                                unit-hdr_cache
pa_cover_cache.c_lookup_wait_fifo_full       lookup passes waiting for results          unit-cache
pa_cover_cache.c_lookup_wait_fifo_empty                                                 unit-cache
pa_cover_cache.c_lookup_part_fifo_full       lookup requests, per half                  unit-cache
pa_cover_cache.c_lookup_part_fifo_empty                                                 unit-cache
pa_cover_cache.c_lookup_result_fifo_full     lookup results, per half                   unit-cache
pa_cover_cache.c_lookup_result_fifo_empty                                               unit-cache
pa_cover_cache.c_dir_fill_fifo_full          directory fill queue, per half             unit-cache
pa_cover_cache.c_dir_fill_fifo_empty                                                    unit-cache
pa_cover_cache.c_sample_queue_full           sample queue                               unit-cache
pa_cover_cache.c_sample_queue_empty                                                     unit-cache
pa_cover_cache.c_sampler_fifo_full           sampler output                             unit-cache
pa_cover_cache.c_sampler_fifo_empty                                                     unit-cache
pa_cover_layer_fetch.c_layer_fifo_full       layer FIFO, per layer                      unit-layer_fetch
pa_cover_compositor.c_layer_fifo_empty                                                  unit-compositor
pa_cover_layer_fetch.c_layer_out_fifo_full   layer FIFO read stage, per layer           unit-layer_fetch
pa_cover_layer_fetch.c_layer_out_fifo_empty                                             unit-layer_fetch
pa_cover_compositor.c_skid_fifo_full         compositor output skid                     unit-compositor
pa_cover_compositor.c_skid_fifo_empty                                                   unit-compositor
pa_cover_out_fifo.c_out_fifo_full            output FIFO                                unit-out_fifo
pa_cover_out_fifo.c_out_fifo_empty                                                      unit-out_fifo
============================================ ========================================== ======================

The line-start FIFO of the mesh walk never holds more than one start. The
walk issues one start and 64 steps per line and stops while 32 steps are
queued, and the lane takes a line's first step together with its start, so
the next start is issued only after the previous one has left. Its full point
is therefore replaced by c_mesh_start_held, a start waiting while the step
credit stops the walk. The header read FIFO fills only while the AXI engine
refuses header reads, which unit-hdr_cache does in a directed scenario. The
tile read FIFO of the header cache fills only behind the fill ring, which
unit-hdr_cache does not model, so the fill-path test and the top-level
cases reach it.

4. Tests
========

Every entry of dv/tests.list and dv/regress.list is listed in this section
with the condition that it drives and the outcome that it checks. ``make test``
runs the entries of dv/tests.list, and ``make regress`` runs those of
dv/regress.list, which section 4.7 lists. A test fails on an assertion of a
bound checker, on a check of its own and, for a unit test, on a missing PASS
line. dv/known_failing.txt names the tests that are expected to fail, and the
known issues give the reason.

4.1 Top-level cases
-------------------

A top-level case is a file of dv/tests/cases, run by dv/top/run_case.sh on
the model of pa_lsr_top. In every case the CPU model checks the slice
latches of each frame, the COMMIT readback and the underflow counters and
interrupt that the expectation asks for. In the cases whose names begin with
counters, err, soak, resetl, layer, restart, source, address, axi, prefetch,
irq and random it also checks every counter, the interrupt status and the
debug reads against the memory model and its own counts. The reference model then
checks each frame of each eye by the expectation that the case states. The
expectations are listed in the following table.

================== ======================================================================
Expectation        Check
================== ======================================================================
exact              every pixel equals the reference model, the frame streamed whole and
                   nothing underflowed
accuracy           as exact, except that the pixels need only meet the accuracy target of
                   the requirements
underflow          exact up to the underflow and the fallback color after it, with
                   UNDERFLOWS, ABORTS and the interrupt counted
exact_or_underflow exact, or underflow as above
aborted            the frame is not compared, and a display reset in it must raise the
                   underflow interrupt
stream             every quad of the frame streamed with no underflow, pixels not
                   compared
================== ======================================================================

Where a COMMIT write falls within 2 clocks of the swap cycle as the CPU
model estimates it from the FRAME_START interrupt, the reference model
accepts either shadow set for that frame. The exact outcome in the swap
cycle is checked by unit-regs.

Every case also reports the fetch amplification of each frame (tile and
header bytes at the port over the stored bytes of the footprint), the
smallest prefetch lead after it was first reached, and the demand misses
that no prefetch covered. A frame fails on amplification only when its case
states a limit, as the three roll cases and four of the release runs of
section 4.5 do. A frame fails on the lead only when its case states a
smallest lead in pixels (lead_min), as the three roll cases do, or when the
lead never reaches that figure. The lead is measured from the tile reads at
the port to the panel position, which stands in for the distance between the
prefetch walk and the demand position.

The layer reads of every frame that has layers are checked in the read log
of the port. The reads of each layer must be the bursts of the Paita-LSR
Interface Specification, section 10.1.2, over its visible rows, each read
once, row by row from the top and left to right within a row. Whether a
layer can request depends in general on its FIFO, but a layer whose visible
part needs at most 192 quads, 16 reads and 16 pieces can request from the
flush to its last read. While such an always-ready layer has reads left, no
other layer may be granted a read for a later line, or for the same line if
it is the higher layer. The figure of 192 quads is the layer FIFO of the
reduced build, so the rule holds in both builds. A frame whose expectation
carries the layer_order option fails if it holds no always-ready layer beside
another layer.

Cases that need no full frame run 256 lines of the 768 x 768 window and say
so in their files. The cases of the image path, the fetch and the poses are
listed in the following table.

======================== ============================================== ============================================
Test                     Condition                                      Outcome checked
======================== ============================================== ============================================
top-identity_modes       identity pose over constant,                   exact
                         base-plus-residual and raw tiles, both eyes,
                         one frame
top-warp_roll            roll -10 to +10, scale 0.8 and 1.3,            accuracy
                         perspective, lens mesh with chromatic offsets,
                         noise and testsrc2 content, border color on
                         eye 1, two frames
top-roll0_raw            all raw tiles, roll 0 at scale 0.8, where a    exact, amplification at most 1.15, prefetch
                         whole tile row is first needed in one line     lead at least 2,048 pixels
                         every 6.4 lines, one frame
top-roll10_s08_raw       all raw tiles, roll +10 (eye 0) and -10 (eye   as top-roll0_raw
                         1) at scale 0.8, one frame
top-roll10_s13_raw       as top-roll10_s08_raw at scale 1.3             as top-roll0_raw
top-source_partial       source of 1000 x 600 pixels (partial header    exact, DITHER 3 gives the 10-bit output,
                         sectors and block rows) reached at every edge, header cache lines by debug read
                         clamp on eye 0 and border color on eye 1,
                         DITHER 3 on eye 0
top-source_outside       256 x 256 source under a 768-pixel line, a     exact
                         pose per slice past every edge, out of range
                         below -1,024 and from 4,096 pixels, W below
                         1/16, clamp and border color
top-address_high         every base address above 4 GB, each eye's      accuracy, counters and debug reads as
                         memory answering only at its own address bits  specified
                         39:32
top-pose_random          two jittered commits a slice besides the       exact
                         steady-motion pose, at random leads from 300
                         clocks after to 2,000 before the latch, inside
                         the pose-change envelope, one frame
top-pose_step_inside     pose steps at frame start and at slice starts  exact
                         committed 4,400 to 4,500 clocks ahead, and
                         late commits of at most 8 texels, two frames
top-pose_step_outside    a step of about 200 source lines committed 20  underflow in frame 0, exact in frame 1
                         clocks before its latch, at slice 12 (eye 0)
                         and at frame start (eye 1)
top-pose_sweep           pose commits stepped one clock a slice from 6  exact
                         clocks after the latch to 16 before it (eye
                         0), random leads (eye 1), three frames
top-prefetch_zero        PREFETCH.LEAD 0, eye 1 all raw at roll 0 and   exact_or_underflow, prefetch counters at 0,
                         scale 0.8, two frames                          no tile or header read before the latch of
                                                                        slice 0
top-hdr_prefetch_end     36 x 32 window at scale 1/8 on constant        exact, no header prefetch dropped at the
                         tiles, so a header prefetch waits on its port  end of a frame (bound checkers), HDR_CACHE
                         when the eye finishes the frame,               status and sector reads as specified
                         PREFETCH.LEAD 1 and 3, latency 20 to 100 ns,
                         HDR_CACHE reads every 10 to 30 clocks on both
                         eyes, three frames
top-latch_lead_min       LATCH_LEAD 1, commits swept across the latch   exact_or_underflow, every latch within 8
                                                                        display clocks of its event, legal tags
top-latch_lead_short     LATCH_LEAD 259 (1.33 lines), commits swept     as top-latch_lead_min
                         across the latch
======================== ============================================== ============================================

The cases of the registers, the frame sequence and the layers are listed in
the following table.

======================== ============================================== ============================================
Test                     Condition                                      Outcome checked
======================== ============================================== ============================================
top-commit_sweep         COMMIT written at -3 to +3 clocks about the    exact with the shadow set that the commit
                         swap cycle with new BORDER_COLOR, BORDER_MODE  time selects, COMMIT read back clear after
                         and DITHER values, three frames                its swap
top-restart_disp_en      DISP_EN cleared in frame 1 at line 100 and set streams idle within 8 clocks, restart at
                         again while both eyes are in the cut frame,    line 0, next frames exact, STATUS follows
                         frame 3 cut in its blanking, eye 1 disabled    DISP_EN, idle frames on the disabled eye
                         after its last quad and enabled two frames
                         later
top-eye_toggle           eye 0 disabled 4 lines before the first active underflow in the cut frame, next frame exact
                         line and eye 1 at line 100, each enabled again
top-flush_grant          300 frames cut 130 to 290 display clocks after no bound assertion (every beat has an open
                         their start and restarted 302 to 360 clocks    read of its frame), the frame after each run
                         after it, constant tiles at 8 clocks of        of 60 exact
                         latency, eye 1 on a random arready
top-dbg_dir_flush        DIRECTORY reads started 6 clocks before to 8   one answer per read (bound assertion), each
                         after the swap cycle of 30 frames per eye,     done within 64 clocks with an entry its slot
                         each followed right after DONE by a read of    can hold, every offset dated, underflow
                         the same slot or of the other half, every
                         frame underflowing
top-irq_enable           IRQ_ENABLE of 0x40, 0x80, 0x00 and 0x17 while  irq_eye follows status and enable at each
                         tile and header errors arrive, partial W1C     poll and stays low in every clock with every
                         clears                                         enable clear, a W1C clears only its bits,
                                                                        status bits match the failed reads, frames
                                                                        exact
top-irq_w1c_latch        W1C of SLICE_LATCH and pose commits at clocks  the last W1C clock that keeps the bit is one
                         around the latch cycle                         after the last latched commit clock, frames
                                                                        exact
top-counters_frame_end   every counter and every debug target read at   equal to the testbench's own counts where
                         frame end                                      observable, frames exact or accuracy
top-layer_edges          layers one quad in size at every corner and    exact
                         edge of the active area
top-layer_bounds         layers of zero width or height, wholly outside exact
                         and reaching past the active area
top-layer_shadow         layer registers changed through the shadow     exact
                         set, three frames
top-layer_overlap        three overlapping layers of 64 quads together  accuracy (eye 0), exact (eye 1)
                         over a warped eye buffer, dither
top-layer_narrow         three layers of 1 to 4 quads on every line, so exact
                         every line starts three new rows
top-layer_wide           one layer as wide as the budget (64 quads) on  exact, every visible quad read once in the
                         every line, eye 0 all raw at roll 10 and scale specified bursts
                         0.8
top-layer_cross          full-size line over 64 lines, rows of 257 and  exact_or_underflow
                         258 quads across 4 KB and piece boundaries,
                         above the budget
top-layer_order          full-size line over 64 lines, a layer of 200   exact, layer reads in the granted order
                         quads beside small layers that start on lines  (layer_order)
                         0 and 20 (eye 0) and 10 and 12 (eye 1), two
                         frames
top-layer_piece_error    failed last read of a piece (whole, last beat, exact with the whole piece transparent
                         first beat), both layers of one line, first
                         and last lines
top-layer_stride         layer strides above, equal to and below the    exact (eye 0), accuracy (eye 1), every
                         row and 0, odd positions and sizes             visible quad read once per row at its own
                                                                        address
======================== ============================================== ============================================

The cases of errors, stalls and resets are listed in the following table.

======================== ============================================== ============================================
Test                     Condition                                      Outcome checked
======================== ============================================== ============================================
top-err_tile_data        SLVERR and DECERR ranges on tile data and on   exact or accuracy with fallback texels,
                         debug reads                                    counters equal the memory model
top-err_header           SLVERR and DECERR on header sectors, reserved  as top-err_tile_data
                         header codes
top-err_hdr_pending      header SLVERR while fills wait on the sector,  accuracy, counters equal the memory model
                         incompressible tiles followed by constant
                         tiles, layers active
top-err_mesh_rows        SLVERR and DECERR on mesh rows, one and both   accuracy
                         bursts of a row
top-err_layer_rows       SLVERR and DECERR on layer rows, one and two   exact
                         bursts
top-tile_error           tile and header read errors, reserved codes    exact
top-axi_exokay           EXOKAY on half of the good beats of every      frames, counters, status and debug reads as
                         client, mixed with failed beats                without EXOKAY, each client saw EXOKAY
top-soak_errors          four frames of random error ranges on every    accuracy, underflow in the stalled frame, no
                         client and a 50 us stall on eye 1              hang
top-stall_underflow      50 us memory stall in frame 1 of eye 0         underflow, next frame exact
top-err_stall_layers     50 us stall on each eye with layers and        underflow, next frame exact or accuracy
                         prefetch active, lens mesh on eye 1
top-err_stall_frame0     50 us stall in the first frame after           underflow, counters of the aborted frame
                         programming, layers active                     equal the memory model, next frame exact or
                                                                        accuracy
top-late_first_quad      memory stalled from frame start so the first   eye 1 underflow, next frames exact
                         quad arrives 0.3 us before (eye 0) and 0.5 us
                         after (eye 1) the first active clock
top-reset_core           core reset alone at line 100 of frame 1        aborted, next frame exact, CTRL reads its
                                                                        reset value in the first clock after the
                                                                        reset
top-reset_disp           display reset alone at line 100 of frame 1     aborted, next frame exact, CTRL reads as
                                                                        written in the first clock after the reset
top-reset_disp_number    display reset in a frame numbered 0            aborted, next frames exact
top-resetl_core          core reset alone at line 150 of frame 1 while  as top-reset_core, accuracy on eye 0
                         layers and prefetch are active
top-resetl_disp          display reset alone at line 150 of frame 1     as top-reset_disp, accuracy on eye 0
                         while layers and prefetch are active
top-random_N             nine cases written by                          exact, or exact_or_underflow where the
                         dv/top/gen_random_case.py --seed N (N = 3, 5,  generator drew a value that the
                         8, 9, 13, 15, 16, 21 and 25): window sizes,    specification leaves open, underflow in a
                         sources, encodings, poses, lens meshes,        frame with an eye toggle, aborted at a
                         layers, shadow writes, AXI latency and         restart
                         reordering, errors, toggles and restarts
                         drawn inside the envelope of the interface
                         specification (sections 4, 6, 10, 11, 12 and
                         16). top-random_3 runs in make test and the
                         other eight in make regress
======================== ============================================== ============================================

4.2 Reduced build
-----------------

Four cases run on models built with PA_REDUCED, one of them with every RAM
wrapper above 4,096 bits built from its SRAM macros (the SYNTHESIS define and
the macro models of the RAM mapping bench), as listed in the following
table. The macro-built case and its model build run in make regress.

======================== ============================================== ============================================
Test                     Condition                                      Outcome checked
======================== ============================================== ============================================
top-counters_reduced     256 x 256 window at 64 of 65 clocks,           exact, counters and debug reads of the
                         PREFETCH.LEAD 8, roll 8 and -8 at scale 0.8    reduced caches
                         and 1.3 on raw tiles, roll -7 and 4 on mixed
                         tiles, two frames
top-counters_gates       one frame of a 256 x 32 window at 64 of 65     exact, counters, counter clear and
                         clocks with 28 blanking lines, PREFETCH.LEAD   interrupts, the debug reads that start
                         8, raw tiles at roll 8 scale 0.9 (eye 0),      before the case ends (the MEMORY reads and
                         mixed tiles with a border color at roll -6     first store slot of eye 0)
                         scale 1.2 (eye 1), latency 150 ns to 1 us
                         with reordering, the window case of the
                         netlist (section 4.8)
top-layer_mesh_reduced   two layers and a lens mesh of 4-line cells     exact_or_underflow, counters and debug reads
top-counters_macro       as top-counters_reduced, RAM wrappers built    as top-counters_reduced
                         from macros
======================== ============================================== ============================================

4.3 Unit tests
--------------

A unit test is a testbench under dv/unit, built by ``make unit NAME=...``.
Its expected values come from a model inside the testbench or from the
reference model. The unit tests are listed in the following table.

======================== ============================================== ============================================
Test                     Condition                                      Outcome checked
======================== ============================================== ============================================
unit-cache               tile cache and sampler: warped and scattered   every quad against the filter model of the
                         quads, quads that straddle tiles, merges onto  testbench, LOOKUPS, MISSES, PREFETCH_FILLS
                         pending prefetches, demand and prefetch echoed and PF_LATE exact, each scenario's events
                         on one tile (demand_prefetch), a prefetch of
                         another tile of the demand's set in the next
                         clock, with holds counted in both orders
                         (demand_prefetch_set), the prefetch
                         cap, full sets with table-only references
                         (full_set, full_set_random), debug reads,
                         abort, reset, a frame of 10,240 quads, the
                         write-back in the select clock
                         (writeback_select), the drop report and the
                         replays of section 4.6
unit-cache_wrap          the tile cache bench with a record held at the the record waits for the fill of its reissued
                         head of the sample queue while 65,546 fills    ticket and samples its own tile, every quad
                         wrap the 16-bit ticket counter back to its     exact
                         ticket (cex_stale_ticket_after_wrap)
unit-cache_rate          quads per clock at roll 10 and scale 0.8, and  warm rate of one quad per clock, known
                         at the geometry limit of 2 texels across and   failing at the geometry limit
                         0.67 down
unit-scan_ahead          25 scenarios of the prefetcher against the     no footprint tile missed, walk rate at least
                         model footprint (roll, scale, perspective,     twice the demand rate where measured
                         lens mesh, border, LEAD 0 to 8, commits,
                         skips, aborts, resets)
unit-scan_ahead_drops    7 scenarios with dropped prefetches, at the    no footprint tile missed apart from those
                         smallest lead, dropped twice, repeated,        left to demand, every retry equal to the
                         pending at frame end, at an abort and at a     checker's model of the retry buffer, entries
                         pose commit                                    cleared
unit-coord_gen           frames with meshes, the narrowest cells, W at  every coordinate exact against a
                         its minimum, no mesh, an abort and held        double-precision computation with one floor
                         latches, random backpressure
unit-decomp              tiles of every mode from an encoder of the     every store write equal to the encoded tile
                         testbench, header errors, batches of each mode or the fallback color, no batch slower than
                                                                        8 clocks a tile
unit-hdr_cache           merged misses, hit under miss, a bad sector    results and debug reads against the header
                         with merged fills and its replacement,         function and the read model
                         prefetch, debug reads against fills, a full
                         read queue, random traffic
unit-axi_fill            fill path and read engine against a            data and errors against the model, at least
                         reordering, interleaving memory model with     0.95 beats a clock at 150 to 310 ns, 48 tile
                         errors: mixed traffic, rate at 150 to 310 ns   reads in flight, held requests on busy tags
                         and at 150 ns to 1 us, every tile ID in        (rate at 1 us reported)
                         flight, 16 layer reads on one ID, mesh and
                         debug tags reused while outstanding, a flush
                         in the first clock without busy while row
                         clients request (no grant and no open read in
                         a flush clock, at least 100 flushes)
unit-axi_fill_seed2      unit-axi_fill at seed 2, in make regress       as unit-axi_fill
unit-axi_fill_seed3      unit-axi_fill at seed 3, in make regress       as unit-axi_fill
unit-layer_fetch         rows of every width class, 4 KB and piece      every quad against the memory and raster
                         crossings, errors on the last read of a piece, model, no compositor wait at the budget, at
                         random frames, three layers on the same and    most 16 reads in flight per layer, each
                         neighbouring lines behind a starved read port  layer's reads in row and burst order, the
                         or a stalled compositor, aborts with up to 16  layer choice as described below
                         reads on one ID, a reset in mid-frame, frames
                         at the budget at 150 ns to 1 us
unit-mesh_fetch          mesh frames with reader stalls, aborts         every vertex against a behavioural memory,
                         mid-fetch, early end, mesh off, random row     zero offsets after an error or reset
                         errors, a reset in mid-fetch
unit-compositor          random frames of 0 to 3 layers and every       every quad against an independent blend and
                         dither depth, an abort in traffic              dither
unit-out_fifo            display timing, output FIFO and frame control: every stream quad, underflow and
                         disable after the start entry is queued, late  resynchronization as specified
                         enable, each reset alone in a frame, the frame
                         number brought round by four quick restarts,
                         other latch leads
unit-regs                reset values, unmapped addresses and strobes,  register values and outcomes as specified, a
                         COMMIT and pending writes swept across the     pose overrun aborting its frame with
                         swap cycle, POSE_COMMIT across the latch       POSE_OVERRUN alone in IRQ_STATUS bits 5:0
                         cycle, interrupts, counters, the debug window, and one POSE_OVERRUNS and ABORTS count, none
                         pose overruns with the frame controller, a     when slice s - 2 ends in the clock before
                         reset in traffic                               the latch, an access in the first clock
                                                                        after the reset
unit-async_fifo          dual-clock FIFO at several clock ratios with   word order and loss only across a reset,
                         resets of either side                          crossing active again after it
unit-sync                pulse, bit and gray-count synchronizers and    pulses delivered once, none from a reset,
                         the held-bus capture at several clock ratios   gray count never back or ahead of the
                         with resets of either side                     source and equal to it once traffic stops,
                                                                        bus equal to its last load
unit-fifo                pa_fifo of six shapes with random traffic,     word order and count
                         flush and reset
unit-ram                 RAM wrappers in their behavioural form         reads against a reference array
unit-ram_map             RAM wrappers built with SYNTHESIS onto the     as unit-ram
                         macro models
======================== ============================================== ============================================

unit-layer_fetch checks the choice between layers of the interface
specification (section 10.1.2) from its own ports. A read fails the check
when another layer could have requested for an earlier line, or for the same
line with a lower number, at the accept of the previous read, with the FIFO
room and pieces counted from the quads that the compositor model has taken.
The unit frees room before the compositor takes a quad, so the check can miss
a wrong choice but does not flag a correct one. The test fails if no read
was chosen while another layer could request.

4.4 Model builds and other checks
---------------------------------

The remaining entries of the two lists are listed in the following table.

======================== ============================================== ============================================
Test                     Condition                                      Outcome checked
======================== ============================================== ============================================
top-model                build of the top-level model                   the build, on which the other top-level
                                                                        cases wait
top-model_reduced        build of the top-level model with PA_REDUCED   the build, on which the reduced cases wait
top-model_macro          build of the top-level model with PA_REDUCED   the build, on which
                         and the RAM macros, in make regress            top-counters_macro waits
model-selftest           reference model self-tests: codec,             each self-test, 99.9 % of values within 1
                         coordinates, filter, layers, dither, compare   LSB of SciPy
                         tool with injected faults, SciPy
                         map_coordinates at order 1 on 24 random 64 x
                         64 homographies
unit-regs_header         C register header compiled against offsets and compile-time assertions
                         reset values typed from the register map
======================== ============================================== ============================================

4.5 Release runs
----------------

``make release`` runs the full-size cases of dv/tests/cases outside CI, as
listed in the following table.

======================== ============================================== ============================================
Case                     Condition                                      Outcome checked
======================== ============================================== ============================================
release_roll0            full size, three frames, all raw, steady       stream, amplification at most 1.15
                         motion, roll 0 at scale 0.8 (eye 0) and 1.3
                         (eye 1)
release_roll_plus10      as release_roll0 at roll +10                   stream, amplification at most 1.15
release_roll_minus10     as release_roll0 at roll -10                   stream, amplification at most 1.15
release_crowded_scale08  as release_roll0 at roll -8 (eye 0) and -6.5   stream, amplification at most 1.15
                         (eye 1), both at scale 0.8, where the most
                         live tiles share one cache set
release_crowded_scale10  as release_crowded_scale08 at roll -7.5 scale  stream, amplification at most 1.15
                         1.0 (eye 0) and roll -6 scale 0.9 (eye 1)
release_crowded_lead     as eye 0 of release_crowded_scale08 on both    stream, amplification at most 1.15
                         eyes, PREFETCH.LEAD 2 (eye 0) and 3 (eye 1)
release_band             full-width band of 512 lines at roll -10 and   stream, amplification at most 1.15
                         +10, scale 0.8, two frames
release_accuracy         one frame per eye, noise, lens mesh with       accuracy
                         chromatic spread, roll 7 with perspective and
                         roll -10, per-slice motion
release_lens_limit       lens mesh at the capacity limit, roll +10      stream, accuracy of eye 0 frame 0
                         scale 0.8 and roll -10 scale 1.3, three frames
release_lens_roll0       roll 0 scale 1.0, lens mesh at the limit (eye  stream, which eye 1 fails as the limit
                         0) and beyond it (eye 1), three frames         predicts
release_lens             lens mesh beyond the limit, three frames       stream, which both eyes fail as the limit
                                                                        predicts
======================== ============================================== ============================================

4.6 Counterexamples of the cache models
---------------------------------------

Each trace found by the cache models while the protocol was settled is kept
in dv/tests/cases/cache_cex and replayed by a scenario of unit-cache, as
listed in the following table.

================================ ======================================================================
Trace                            Scenario of unit-cache
================================ ======================================================================
hit_on_replaced_way              cex_hit_on_replaced_way
stale_directory_read             cex_stale_directory_read
stall_without_table_writeback    cex_stall_without_table_writeback
table_writeback_pin_regression   cex_table_writeback_pin_regression
younger_quad_takes_last_way      cex_younger_quad_takes_last_way
flush_with_read_in_flight        cex_flush_with_read_in_flight
ring_entry_across_ticket_wrap    cex_ticket_wrap (67,964 fills, so the 16-bit ticket counter wraps)
stale_ticket_after_wrap          cex_stale_ticket_after_wrap, run alone as unit-cache_wrap (a record
                                 held at the head while 65,546 fills pass in rounds of 368 prefetches)
================================ ======================================================================

4.7 Regression runs
-------------------

``make regress`` runs the entries of dv/regress.list outside CI, with the
runner, the pass rules and the known failing list of ``make test``. Each of
its tests repeats a check that a test of make test already makes, at another
seed or on another build of the same RTL. None of them is the only test of a
cover point of section 3, of a finding of the design review or of a measured
target, and ``make coverage`` passes on the data of the tests that remain in
make test. The top-level cases run on the model that make test builds in
build/top, with coverage, so neither target rebuilds the model of the other.
Results, times and data files go to build/regress, which make coverage does
not read.

The tests of make regress are listed in the following table with the tests of
make test that make the same checks.

======================== ==========================================================
Test                     Same check in make test
======================== ==========================================================
top-model                top-model, whose build make regress finds up to date when
                         make test has run first
top-random_5, 8, 9, 13,  top-random_3, and the directed cases of the features that
15, 16, 21 and 25        they draw (for example top-eye_toggle, top-restart_disp_en,
                         top-err_tile_data, top-err_header and top-err_layer_rows)
unit-axi_fill_seed2      unit-axi_fill
unit-axi_fill_seed3      unit-axi_fill
top-model_macro          top-model_reduced, with the macro mapping of the RAM
                         wrappers checked by unit-ram_map
top-counters_macro       top-counters_reduced and unit-ram_map
======================== ==========================================================

4.8 Gate-level tests
--------------------

``make gates`` (scripts/run_gates.sh) synthesizes pa_lsr_top at the reduced
build and runs the two tests below on the netlist outside CI. The window step
runs a top-level case in Verilator with random initial values, with every
unit module of the netlist in a library of its own and the top-level
testbench without its bound checkers. The reset step runs
dv/gates/tb_gates_reset.sv in Icarus on a copy of the netlist in which every
cell is a UDP derived from its liberty function. Each UDP is first compared
with the platform's model of its cell, and the RAM macros are models that
write X wherever an unknown enable or address could write. The tests are
listed in the following table.

======================== ============================================== ============================================
Step                     Condition                                      Outcome checked
======================== ============================================== ============================================
window                   top-counters_gates on the netlist (GATES_CASE  as top-counters_gates, the first accepted
                         names another case)                            read that differs from the RTL run of the
                                                                        case reported
reset, control run       both resets withheld, outputs checked for 64   at least one control output unknown, so the
                         core clocks                                    checks can fail
reset, power_on          both resets from X for 8 clocks of both        the 16 control outputs (pready, pslverr,
                         domains, an ID read in the first clock after   both interrupts, both ARVALID and RREADY,
                         the core reset, VERSION, CTRL and an unmapped  both stream valids, frame and line markers)
                         read, 256 idle clocks                          known in every clock from the end of the
                                                                        power-on hold, low in reset, read values
reset, full (default)    power_on, then the display timing of a 16 x    as power_on, AR fields and stream data known
                         32 window (4 of 48 clocks, 36 lines, lead      when valid, one frame and 32 line markers
                         96), both shadow sets, a pose per eye, CTRL    per eye, every quad black, POSE_COMMITTED
                         and one frame of both eyes from an in-order    and POSE_LATCHED0 with the written tag,
                         responder of zero data                         FRAME_START and SLICE_LATCH set with no
                                                                        other status bit, both interrupts high,
                                                                        no underflow, tile and header reads, every
                                                                        quad of the frame counted
reset, domains           full, then a display reset alone in an active  as full, streams idle in and after each
                         line, a frame, a core reset alone with reads   reset, CTRL as specified in the first clock
                         in flight, the block programmed again and a    after each reset, second frame as the first
                         second frame
======================== ============================================== ============================================

5. Proofs and Models
====================

5.1 Proofs
----------

``make formal`` runs the SymbiYosys proofs of dv/formal at reduced sizes,
two at a time with a limit of 420 s each, and fails unless every proof passes
and every reach task is reached. A prove task holds with no bound. Each
property is also written as concurrent SVA in a bound checker, which runs in
make test. The harnesses, sizes and invariants are described in
dv/formal/README.rst. The tasks are listed in the following table.

=============== ================================================ ========================== ==========
Task            Property                                         Size                       Mode
=============== ================================================ ========================== ==========
out_fifo        every entry that the output FIFO shows carries   FIFO of 4 entries          prove
                the current frame's 2-bit number and was written
                after the last reset of either domain
out_fifo_reach  an entry shown after a resynchronization, after  as out_fifo                cover, 40
                each reset, after a restart and after an eye
                disable
fill            every issued tile read returns exactly once,     ring of 3, one header ID   prove
                within two clocks of its last beat, and ring
                entries leave in ticket order
fill_reach      interleaved beats, a ring wrap, a full ring,     as fill                    cover, 24
                held tile and header tags
fill_busy       no tile, header, mesh or debug ID is issued      every ID pool at full size prove
                while a read on it is outstanding, whatever tags
                the clients present
sample_order    every quad that enters the sample queue leaves   queue of 2, 2 tickets      prove
                the sampler once and in entry order
sample_bound    every queued quad leaves the sampler within 34   as sample_order            prove
                clocks
sample_reach    a quad served late (section 5.2)                 as sample_order            cover, 26
tile_dir        the directory never allocates a slot that is     one half of 2 sets by 8    prove
                pending, held, or pinned by a quad not yet       ways
                retired
tile_dir_reach  an allocation that replaces a valid tile         as tile_dir                bmc, 24
layer           no layer tag has more than 16 reads in flight    full size                  prove
layer_reach     16 reads in flight on one tag (section 5.2)      as layer                   cover, 40
=============== ================================================ ========================== ==========

The task wrap_short of the output FIFO harness, which make formal does not
run, brings the 2-bit frame number round with frames of 2 display clocks and
shows an entry four frames old as current, the case that the interface
specification (section 12) rules out for software.

5.2 Limits reached in proofs
----------------------------

Some limits are reached only by the reach tasks of ``make formal``, at the
harnesses of the proofs, so make coverage does not look for them. They are
listed in the following table.

============= =============== ============================================ ============
Harness       Cover           Event                                        Reach task
============= =============== ============================================ ============
pa_layer_fv   c_limit         16 reads in flight on the tag of layer 1     layer_reach
pa_sample_fv  c_long_service  quad served 14 clocks after it entered       sample_reach
============= =============== ============================================ ============

5.3 Protocol models
-------------------

``make model`` runs the two Murphi models of dv/murphi outside CI, the
message model of the cache slot protocol and the clock-by-clock model of
one directory half, and fails on an error, on a deadlock and on a run longer
than five minutes. What each model leaves out is stated in
dv/murphi/README.rst.

6. Mutants
==========

``make mutants`` applies each row of dv/mutants.tsv (old text, new text and
the catching test of one RTL line) to a copy of the tree, runs that test,
and fails on a survivor that carries no waiver. The catching tests are all
unit tests. m010 and m028 are waived as equivalent, with the reason in their
rows. m001 left the table when the gray pointer logic that held its line
moved into the gray counter crossing wrapper, so the table has 36 rows.
m037 turns the line count of the layer choice downwards. It leaves every
pixel exact and is caught by the layer choice checks of unit-layer_fetch, the
test in its row, and of top-layer_order.

7. Measured Results
===================

7.1 Line and branch coverage
----------------------------

``make coverage`` after a full ``make test`` of 74 tests in a clean-clone CI
run of tree e6ec49e pinned to 2 cores (73 passed, and unit-cache_rate failed
as listed in the known issues and still wrote its data) read 70 data files.
It reported 100.0 % of the line points (1,432 of 1,432) and 99.8 % of the
branch points (1,068 of 1,070) of rtl/ after the exclusions of
dv/coverage/exclusions.txt. Since that tree only documents have changed.

The files below 100 % are listed in the following table.

======================== ============== ============== ==========================================
File                     Line points    Branch points  Missed
======================== ============== ============== ==========================================
rtl/pa_cache_dbg.sv      6 of 6         17 of 18       a debug read not issued in its first clock
rtl/pa_coord_ctl.sv      28 of 28       27 of 28       the setup state held for a clock
======================== ============== ============== ==========================================

7.2 Cover points
----------------

The same run hit every one of the 93 cover points listed in section 3. The
hit counts and the tests that hit each point are printed by
``make coverage``.

7.3 Mutants
-----------

``make mutants`` in a clean-clone CI run of tree e6ec49e pinned to 2 cores
killed 33 of the 35 rows and took 460 s. The two waived rows are the only
ones not killed.
