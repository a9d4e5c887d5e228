.. ============================================================================
.. known_issues.rst : open items, missed targets and unbuilt features
.. ============================================================================

=======================
Paita-LSR Known Issues
=======================

1. Open Items
=============

Each item below is a missed target, a failing test, a check that was not run
or a weakness found by analysis. Figures name the make target or test that
measured them. Tests that fail are listed in dv/known_failing.txt, so that
make test reports them without failing.

The items are listed in the following table.

===== ============================================ ===========================================
ID    Item                                         Reason and figure
===== ============================================ ===========================================
K-1   Underflow with a lens mesh beyond the        make release, release_lens (red and blue 15
      capacity limit                               source pixels apart, three frames, tree
                                                   before the prefetch retry): one underflow
                                                   per eye in every frame, eye 0 at line 0 and
                                                   eye 1 near lines 356, 324 and 292.
                                                   release_lens_roll0 eye 1 (8 pixels, roll 0,
                                                   scale 1.0) underflows in every frame too.
                                                   Both meshes are beyond the limit of 5.75
                                                   pixels that the specification states
                                                   (section 16.4), so these are the specified
                                                   outcome, kept as a stated limit of the
                                                   fixed cache size
K-2   Amplification after a pose step              top-pose_step_inside eye 1 frame 1 reads
                                                   1.610 times its footprint, because the pose
                                                   step moves the source window back over rows
                                                   read earlier in the frame. The
                                                   specification bounds amplification for
                                                   steady motion only (section 16.3)
K-3   Cache lookup rate below one quad per clock   unit-cache_rate: 0.987 quads per clock warm
      at the geometry limit                        and 0.933 cold at 2 texels across and 0.67
                                                   down, because line starts need up to 12
                                                   directory lookups. Listed as known failing
K-4   AXI port below one beat per clock at the     unit-axi_fill: 0.828, 0.830 and 0.826 R
      worst latency                                beats per clock at 150 ns to 1 us at seeds
                                                   1, 2 and 3 (0.997 to 0.999 at 150 to 310
                                                   ns). The fill ring releases in ticket
                                                   order, so finished tiles wait behind a slow
                                                   head read
K-6   Amplification above the target in            make release, release_crowded_scale08
      crowded cache sets                           (three full-size frames, all raw, 150 ns
                                                   to 1 us, PREFETCH.LEAD 4): at roll -8 and
                                                   scale 0.8 eye 0 reads 1.164, 1.159 and
                                                   1.156 times its footprint, above the
                                                   target of 1.15, with no underflow. This is
                                                   a missed target. make occupancy finds up to
                                                   10 live tiles in one set of 8 ways at roll
                                                   -9 to -6 degrees and scale 0.8 to 1.0, and
                                                   tiles of such sets are evicted before
                                                   demand reaches them (19 % of demand misses
                                                   not covered by a prefetch, about 21,000
                                                   drop reports per frame lost from the full
                                                   retry buffer). The other crowded poses
                                                   stay within the target: roll -6.5 at scale
                                                   0.8 reads 1.133 to 1.134, roll -6 at scale
                                                   0.9 1.037 to 1.043 and roll -7.5 at scale
                                                   1.0 1.009 (release_crowded_scale08 and
                                                   release_crowded_scale10). At roll -8 and
                                                   scale 0.8 a shorter lead reads 1.012 to
                                                   1.014 at PREFETCH.LEAD 2 and 1.095 to 1.099
                                                   at LEAD 3, with no underflow
                                                   (release_crowded_lead), and LEAD 1
                                                   underflows at roll 0 (K-12)
K-7   Layout of the units still open               make pnr has laid out 38 of the 62 unit
                                                   wrappers clean with the current
                                                   constraints, 3 of them (pa_hdr_cache_flat,
                                                   pa_tile_dir_fill_flat,
                                                   pa_scan_box_tile_flat) on the RTL before
                                                   the RAM wrappers were rewritten, which
                                                   yosys proved equivalent at every parameter
                                                   set of the design. The layout table of the
                                                   README names the 24 that are open. Most
                                                   were not reached, because the machine held
                                                   one large layout at a time beside the other
                                                   work. pa_tile_store_flat missed in both of
                                                   its attempts: hold repair stopped at its
                                                   buffer limit (4,206 macro input pins short
                                                   by up to 519 ps), and with 600 ps of
                                                   launching clock latency on its ports 457
                                                   pins were short by up to 69 ps and detailed
                                                   placement found no site for one of the 491
                                                   hold buffers beside the macros.
                                                   pa_layer_fetch_flat ran out of a 9 GB cap
                                                   in detailed route (peak 9.2 GB).
                                                   pa_decomp_pixel_flat routed while its
                                                   output was wrongly timed in the display
                                                   domain, and with the corrected constraints
                                                   its input-to-output path misses setup by
                                                   508 ps before repair
K-8   Retry buffer overflows at full size          release_accuracy (final tree): eye 0
                                                   retried 5,267 dropped prefetches and
                                                   discarded 4,539 reports from a full buffer,
                                                   eye 1 retried 11,432 and discarded 12,296.
                                                   3.1 % and 7.6 % of demand misses were not
                                                   covered by a prefetch. The 768 cases see
                                                   almost no drops (top-pose_step_inside eye 1
                                                   frame 1 retries 10), so the retry path is
                                                   exercised at the top level mainly by the
                                                   release runs and by unit-scan_ahead_drops
K-9   Layer budget needs half of the R channel     The layer budget of the specification
                                                   (section 10.1.2) holds while at least half
                                                   of the R-channel clocks are free for layer
                                                   beats. unit-layer_fetch saw compositor
                                                   waits with 35 to 40 % free, for FIFOs of
                                                   256, 384 and 512 quads alike
K-10  Mutants m010 and m028 waived                 Equivalent, with the reason in each row of
                                                   the mutant table
K-11  Prefetch boxes with wide chromatic spread    The probe box covers the three channels
                                                   together and requests nothing when it spans
                                                   more than 8 x 8 tiles, which a lens mesh
                                                   whose channels part by more than about 40
                                                   pixels reaches. Wide spreads also fetch the
                                                   tiles between the channels
K-12  Prefetch lead set in lines                   The lead is PREFETCH.LEAD lines. LEAD 1 or
                                                   2 on a 768-pixel line stays below 2,048
                                                   pixels, and at full size LEAD 1 (3,072
                                                   pixels) underflows at roll 0, scale 0.8,
                                                   where a new tile row enters (a full-size
                                                   run at LEAD 1, which no case of the
                                                   repository repeats). The reset value of 4
                                                   meets the targets in every run. After a
                                                   restart or a skip the walk makes about 6.5
                                                   output pixels per clock, and with mesh
                                                   cells shorter than about PREFETCH.LEAD + 2
                                                   lines the walk waits for mesh rows
K-13  Counters seen only by bounds                 HDR_ERRORS, LOOKUPS, LOOKUP_STALLS,
                                                   TICKET_WAITS and the PF counters,
                                                   PF_RETRIES and PF_RETRY_LOST among them,
                                                   are checked at the top level against bounds
                                                   and relations only, because their exact
                                                   values are not observable at the ports.
                                                   unit-cache checks LOOKUPS, MISSES,
                                                   PREFETCH_FILLS and PF_LATE exactly, and
                                                   unit-scan_ahead_drops checks PF_RETRIES and
                                                   PF_RETRY_LOST against its model of the
                                                   retry buffer
K-14  Murphi models cut down                       Both models keep one set, because the
                                                   message model with two sets did not finish
                                                   within 10 minutes. The pipeline model keeps
                                                   2 queued quads (3,724,963 states, 215 s on
                                                   two threads); with 3 it passed 7.4 million
                                                   states without error and was stopped after
                                                   27 minutes. The pipeline model leaves out
                                                   the drop report, which writes no directory
                                                   state
K-16  Amplification at the lens limit              make release, release_lens_limit (tree
                                                   before the prefetch retry): eye 1 (roll
                                                   -10, scale 1.3, 5.75 pixels) read 1.147,
                                                   1.150 and 1.149 times its footprint, at the
                                                   target of 1.15
K-17  Formal proofs at reduced sizes or by         make formal proves the output FIFO (4
      argument                                     entries), the fill path (ring of 3), the
                                                   busy-ID rule (every ID pool at full size),
                                                   the directory (one half, 2 sets of 8 ways),
                                                   the sample order and the sample bound of 34
                                                   clocks (queue of 2) and the limit of 16
                                                   reads per layer ID unbounded. The check
                                                   that every quad picked by the sampler is
                                                   released runs in simulation only, because
                                                   it is not inductive on the invariants of
                                                   the sample harness. The output FIFO proof
                                                   names frames by their 2-bit number, because
                                                   its frames may be one clock long. The wrap
                                                   of that number is covered by the argument
                                                   of the interface specification (section
                                                   12), by unit-out_fifo and by the epoch form
                                                   of the checker in simulation, and abc pdr
                                                   did not converge on the epoch form. A proof
                                                   that abc pdr fails can end as ERROR rather
                                                   than FAIL, because yosys-witness cannot
                                                   convert its counterexample, and it still
                                                   fails make formal
K-18  CI time above its aim                        From a clean clone pinned to 2 cores, with
                                                   layouts and gate-level runs on the other 6
                                                   cores of the machine, the current tree's
                                                   .ci/run passed in 2,533 s (make test 2,030
                                                   s wall for 74 tests, make mutants 460 s),
                                                   within the 75 minutes that a 2-core run may
                                                   take but above the 30 minutes that CI aims
                                                   at. Further random seeds, the second and
                                                   third seeds of unit-axi_fill and the
                                                   macro-built reduced model run in make
                                                   regress outside CI. The 2-core time on an
                                                   otherwise idle machine has not been
                                                   measured
K-19  Output FIFO entry shown after rapid display  A DISP_EN restart sooner than 300 display
      restarts                                     clocks after the previous frame start can
                                                   bring the 2-bit number of an entry still
                                                   waiting in the output FIFO round to the
                                                   current frame's number, and the entry is
                                                   then shown. The interface specification
                                                   (section 12) makes this a rule for
                                                   software. The wrap_short task of the output
                                                   FIFO harness shows the case with frames of
                                                   2 display clocks, and make formal does not
                                                   run it
K-20  Prefetch lead at slice boundaries on short   The walk stays PREFETCH.LEAD lines past the
      lines                                        demand position, which is held at each
                                                   slice boundary until the slice's pose is
                                                   latched. On lines shorter than 2,048 / LEAD
                                                   pixels the lead there falls below 2,048
                                                   pixels, and a tile row first needed after
                                                   the latch can arrive late. The reduced
                                                   cases, on 256-pixel lines, therefore run at
                                                   LEAD 8. Full-size lines give 12,288 pixels
                                                   at LEAD 4
K-21  No underflow envelope for the reduced build  On the window of top-counters_reduced (256
                                                   x 256, DISP_VTOT 284, LATCH_LEAD 130,
                                                   PREFETCH.LEAD 8) at roll 0 about the
                                                   centers of window and source, both eyes
                                                   underflow in every frame. With every read
                                                   answered 1 us after its address in order,
                                                   the first underflow is at active line 34 at
                                                   scale 0.9 and at line 38 at scale 0.8, and
                                                   with 150 ns at lines 34 and 64. At
                                                   PREFETCH.LEAD 4 the same poses pass with
                                                   150 ns. Of 12 poses drawn within roll 8
                                                   degrees and scale 0.8 to 1.3, with latency
                                                   uniform over 150 ns to 1 us, one (roll 0.5,
                                                   scale 0.83) underflowed. These runs varied
                                                   the case and are not kept in the
                                                   repository. At roll 10 degrees and scale
                                                   0.8 to 0.9 (seeds 181 and 977, lines 41 to
                                                   49) a set needs more than its 8 ways within
                                                   8 lines and the PREFETCHED cap of 48 stops
                                                   the walk, and a one-frame 256 x 32 window
                                                   from a cold cache underflowed at line 9 at
                                                   roll 8 and scale 0.8, so top-counters_gates
                                                   runs eye 0 at scale 0.9. The specification
                                                   therefore states no envelope for the
                                                   reduced build (section 18.3) and names the
                                                   frames that its cases run
K-22  Split units checked by co-simulation         Every unit past 40,000 cells is built from
                                                   sub-units with layout wrappers of their
                                                   own, and the parents hold only wiring and
                                                   at most 17 gates each. The split was
                                                   checked against the RTL before it (tree
                                                   ff615ec) by co-simulating the layout
                                                   wrapper of each split unit, old and new
                                                   side by side with every output compared in
                                                   every clock (data from unreset storage
                                                   while its valid is asserted), over 8 to 131
                                                   million clocks per unit with random resets,
                                                   with no mismatch, and a planted fault in a
                                                   copy of each unit was caught. The move of
                                                   the directory's own logic into
                                                   pa_tile_dir_ctl was co-simulated the same
                                                   way over 9 million clocks at full size and
                                                   reduced, with no mismatch. Of two planted
                                                   faults that harness caught one and missed a
                                                   change of the prefetch cap comparison,
                                                   because its traffic never holds the
                                                   prefetch count at the cap. Formal
                                                   equivalence closed only for the homography
                                                   evaluator and for the decoder's row
                                                   extract, which explains the decoder's fall
                                                   from 83,869 to 68,965 cells. yosys left
                                                   most points of the other units open within
                                                   30 to 40 minutes, because their registers
                                                   moved into sub-modules under other names.
                                                   The harnesses of these co-simulations are
                                                   not part of the repository
K-24  Pose overrun reached in a unit bench only    With display timing that follows the rules
                                                   of the interface specification (section
                                                   4.1) the underflow aborts a frame before
                                                   any pose overrun can occur (section 6.3),
                                                   so no top-level case reaches it. unit-regs
                                                   drives the frame controller beside the
                                                   register file with a coordinate-generator
                                                   position of its own, so the overrun path is
                                                   checked there, but its wiring inside the
                                                   eye is not
K-25  Valid after DISP_EN falls excused at the top The top-level timing reference stops when
      level                                        it sees DISP_EN fall or a core reset, and
                                                   the panel model then excuses any valid for
                                                   8 display clocks, so a stray valid quad in
                                                   that window is not caught by the top-level
                                                   cases. A core reset that changed the
                                                   display geometry under a running timing
                                                   gave such a quad (a 17th valid clock in a
                                                   line of 16 quads), which is fixed. That
                                                   fault is caught by the geometry checker
                                                   bound into the display timing
                                                   (pa_disp_cfg_chk), not by a top-level case
K-26  Directory slot writes listed twice           The 19 slot-write ports of one clock are
                                                   listed in pa_tile_dir_slots and again in
                                                   pa_tile_dir_way. An interface for them was
                                                   tried: Verilator 5.052 binds a modport
                                                   select passed through a generic interface
                                                   port to the bus of another instance (it
                                                   broke the set copy of the second half), and
                                                   the synthesis flow, which keeps the unit
                                                   hierarchy, refuses a generic interface port
                                                   on a kept module
K-27  Testbench rules that can be weaker or fail   The top-level testbench requires at least
      by chance                                    one EXOKAY answer per client when a case
                                                   asks for EXOKAY beats, which can fail by
                                                   chance when the share is below 100 % and a
                                                   client has few error-free beats, and always
                                                   fails when every beat of a client hit an
                                                   error range. No case of the repository
                                                   meets either condition. The debug checks of
                                                   the second eye often start after their
                                                   frame has ended, and their header scan then
                                                   checks every line but no longer requires a
                                                   valid one. The shortest random case
                                                   (top-random_15, make regress) ends before
                                                   its debug check starts
K-28  Gate-level flop model and reach              The window case of make gates runs with the
                                                   project's own model of the flop DFFHQx4,
                                                   because Verilator 5.052 simulates the
                                                   platform's model of it wrongly in the
                                                   reduced netlist (the scan-ahead generator's
                                                   netlist went wrong at clock 459 of a
                                                   replayed trace with it and agreed for 1,501
                                                   clocks with a plain flop). No smaller case
                                                   was found: a 3-flop shift chain and a 2-bit
                                                   counter of platform cells simulate
                                                   correctly. The window case covers one
                                                   frame, in which the debug checks reach only
                                                   the memory reads and the first store slot
                                                   of eye 0. The reset test's domains sequence
                                                   (each domain reset alone) has not run on
                                                   the netlist
K-29  Frame-start cases caught by assertions       top-flush_grant meets a read granted in
      only                                         the clock of a flush in about one restart
                                                   in a hundred at the nominal clocks, so it
                                                   runs 300 restarts, and the mend it checks
                                                   is seen only through the bound fill-ring
                                                   and header-cache assertions. The second
                                                   answer of a DIRECTORY read that met a
                                                   flush is dropped before the ports, so
                                                   top-dbg_dir_flush relies on the directory
                                                   checker's one-answer assertion. The
                                                   testbench's PREFETCH.LEAD 0 check counts
                                                   tile reads of a cut frame granted after
                                                   the next frame start against the new
                                                   frame, so no case combines LEAD 0 with
                                                   restarts
K-30  Layer choice checked only in part            The top-level comparison checks the choice
                                                   between layers only against layers whose
                                                   visible part needs at most 192 quads, 16
                                                   reads and 16 pieces, which can request at
                                                   every point of the frame. The order between
                                                   two larger layers is not checked at the
                                                   ports. unit-layer_fetch checks each choice
                                                   against the layers that could request when
                                                   the previous read was granted, so a layer
                                                   that became able after that grant is not
                                                   compared. It counts FIFO room and pieces
                                                   from the quads its compositor model has
                                                   taken, while the unit frees them up to 3
                                                   quads earlier, so a wrong choice made
                                                   within that margin of the FIFO or piece
                                                   limit can pass
===== ============================================ ===========================================
