.. ============================================================================
.. test_plan.rst : cover points, coverage measurement and their tests
.. ============================================================================

====================
Paita-LSR Test Plan
====================

1. Verification Structure
=========================

Paita-LSR is verified by the self-checking unit and top-level tests of
``make test``, listed in dv/tests.list. The unit testbenches drive one unit or
one cluster of units. The top-level testbench drives the flat ports of
pa_lsr_top through the AXI memory model, the panel sinks and the CPU model,
and compares every streamed frame with the reference model. Every test runs
with the concurrent assertions of the bound checkers enabled.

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
is missed or when a cover point of section 3 has not been hit.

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

The cost of the instrumentation was measured on one unit test and one
top-level case, each built once plain and once instrumented and run side by
side on the same loaded 8-core machine. The plain build is the tree before
the cover modules, with slow code at -O1. The simulation times below are
Verilator's own CPU seconds for the run.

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
test hits a point, the directed test is named first. The tests of section 4
confirm every name except those marked there as not hit or not run.

3.1 Tile format and fill path
-----------------------------

The decoder points take the mode of every tile that the decoder pops without
a header or read error, paired with the mode of the tile it popped before.
Constant, base-plus-residual (bpr) and raw tiles give nine pairs. The pair of
an incompressible (raw) tile followed by   a constant tile is the corner case of
the requirements. The header points take   a failed header sector read while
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
the specification (section 11) and take the beat's RRESP, on either eye.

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
an allocation is any lookup for the tile that the write stage allocated in
the previous clock. A replay is a demand miss without an eligible way or
fill-queue room, and a hold keeps a request in the read stage for one clock
while the write stage allocates in its set (specification, section 17.2). A
forward point is a table write-back to the set of a prefetch or demand lookup
in the clock in which that set is selected, which the registered set must
take. It is on the same way when the read stage then hits or chooses as
victim the way written back, and on another way otherwise. A
prefetch drop is a prefetch lookup that the directory reports as dropped,
and its retry is an accepted offer of a reported tile (section 14.8). The
border points take a quad whose bilinear footprint reaches outside the source
image in some channel, in each border mode.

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

The register points follow the access-phase rules of the specification
(sections 6.2 and 6.3).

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
pa_cover_hdr_cache.c_hdr_tile_fifo_full      tile reads after their header              unit-hdr_cache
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
refuses header reads, which unit-hdr_cache does in a directed scenario.

3.8 Behaviour checked at the ports
----------------------------------

Some specified behaviour is seen only at the ports and registers and has no
cover point. The cases that check it are listed in the following table.

=============================================== ========================================== ==========================
Behaviour                                       Check                                      Test
=============================================== ========================================== ==========================
DISP_EN cleared in a frame and set again, a     streams idle within 8 clocks, restart at   top-restart_disp_en
frame that starts with the eye disabled         line 0 and next frame exact, STATUS
                                                follows DISP_EN, idle eye stream
Source of 125 x 75 tiles, partial header        every frame exact in clamp and border      top-source_partial
sectors and block rows, DITHER 3                mode, header cache lines by debug read
Every base address above 4 GB                   memory answers only at its bits 39:32,     top-address_high
                                                frames, counters and debug reads as
                                                specified
IRQ_ENABLE of 0x40, 0x80, 0x00 and 0x17 while   irq_eye follows status and enable at each  top-irq_enable
tile and header errors arrive                   poll and stays low with every enable
                                                clear, a W1C clears only its bits, status
                                                bits match the failed reads
W1C of SLICE_LATCH around the latch cycle       the last W1C clock that keeps the bit is   top-irq_w1c_latch
                                                one after the last latched commit clock
LATCH_LEAD 1 and 259 (1.33 lines), commits      every latch within 8 display clocks of     top-latch_lead_min,
across the latch                                its event, legal tags, frames exact or     top-latch_lead_short
                                                exact up to an underflow
PREFETCH.LEAD 0                                 prefetch counters zero, no tile or header  top-prefetch_zero
                                                read before the latch of slice 0, frames
                                                exact or exact up to an underflow
EXOKAY on tile, header, mesh, layer and debug   frames, counters, status and debug reads   top-axi_exokay
reads, mixed with failed beats                  as without EXOKAY
Layer strides of 0, below, equal to and above   frames exact, every visible quad read      top-layer_stride
the row, odd positions and sizes                once per row at its own address
Source sampled past every edge, out of range    every frame exact in clamp and border      top-source_outside
and with W below 1/16                           mode
Reduced build with a lens mesh and two layers   frames exact or exact up to an underflow,  top-layer_mesh_reduced
                                                counters and debug reads of the reduced
                                                caches
Slice latch while the generator is still in     frame aborted, POSE_OVERRUN alone in       unit-regs
slice s - 2, on both table entries, also when   IRQ_STATUS bits 5:0, irq_eye only when
slice s - 2 ends in the clock after the latch   enabled, POSE_OVERRUNS and ABORTS one per
cycle, and a latch just after slice s - 2 ended overrun and none for a later latch of the
                                                aborted frame, no abort when the slice
                                                ended in the clock before the latch
=============================================== ========================================== ==========================

3.9 Limits reached in proofs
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

4. Measured Results
===================

4.1 Line and branch coverage
----------------------------

``make coverage`` after a full ``make test`` of 73 tests from a clean clone
(72 passed, and unit-cache_rate failed as listed in the known issues and still
wrote its data) read 69 data files. It reported 100.0 % of the line points
(1,436 of 1,436) and 99.8 % of the branch points (1,074 of 1,076) of rtl/
after the exclusions of dv/coverage/exclusions.txt.

The files below 100 % are listed in the following table.

======================== ============== ============== ==========================================
File                     Line points    Branch points  Missed
======================== ============== ============== ==========================================
rtl/pa_cache_dbg.sv      6 of 6         17 of 18       a debug read not issued in its first clock
rtl/pa_coord_ctl.sv      28 of 28       27 of 28       the setup state held for a clock
======================== ============== ============== ==========================================

4.2 Cover points
----------------

The same run hit every one of the 93 cover points listed in section 3. The
hit counts and the tests that hit each point are printed by
``make coverage``.
