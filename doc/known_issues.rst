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
K-6   Set occupancy above the ways                 make occupancy fails: up to 10 live tiles
                                                   in one set of 8 ways with the identity mesh
                                                   (roll -9 to -6 degrees, scale 0.8 to 1.0).
                                                   The replacement keeps the full-size roll
                                                   amplification at 1.004 to 1.079 (make
                                                   release), but a crowded set still costs
                                                   refetches
K-7   Layout of most units and the gate-level test make synth of the full-size logic passed
                                                   with no negative slack (one eye and the
                                                   shared units apart, the whole top not
                                                   synthesized). make pnr has laid out
                                                   pa_hdr_cache clean with the constraints
                                                   that carry the launching clock latency, and
                                                   pa_counters and pa_frame_ctrl with the
                                                   earlier constraints. The other 26 unit and
                                                   sub-unit wrappers have not been laid out,
                                                   because each past 20,000 cells takes one to
                                                   three hours alone, and pa_shared_flat
                                                   missed twice under the earlier constraints.
                                                   The reduced top has not been synthesized,
                                                   so make gates has not run its window case
                                                   or its reset test on it. Its scripts and
                                                   the reset test from X ran only on a netlist
                                                   of the shared units (19,999 checks in
                                                   Icarus, no unknown output, and 13,958
                                                   failures with the resets withheld)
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
                                                   where a new tile row enters (release_band
                                                   at LEAD 1). The reset value of 4 meets the
                                                   targets in every run. After a restart or a
                                                   skip the walk makes about 6.5 output pixels
                                                   per clock, and with mesh cells shorter than
                                                   about PREFETCH.LEAD + 2 lines the walk
                                                   waits for mesh rows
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
K-17  Formal proofs bounded, at reduced sizes or   make formal proves the output FIFO (4
      by argument                                  entries), the fill path (ring of 3), the
                                                   busy-ID rule (every ID pool at full size),
                                                   the directory (one half, 2 sets of 8 ways)
                                                   and the sample order (queue of 2)
                                                   unbounded. The sample bound of 34 clocks is
                                                   proved to depth 44 only, which follows
                                                   quads picked in about the first 7 clocks to
                                                   their end, because abc pdr and k-induction
                                                   did not close it. The output FIFO proof
                                                   names frames by their 2-bit number, because
                                                   its frames may be one clock long. The wrap
                                                   of that number is covered by the argument
                                                   of the interface specification (section
                                                   12), by unit-out_fifo and by the epoch form
                                                   of the checker in simulation, and abc pdr
                                                   did not converge on the epoch form. The
                                                   limit of 16 reads in flight per layer ID is
                                                   checked by simulation assertions only,
                                                   because abc pdr did not finish it within
                                                   140 s. The sample-path checker judges its
                                                   environment by the sampler's own completed
                                                   count, so a sampler that loses ticket
                                                   completions switches the check off instead
                                                   of failing it. A proof that abc pdr fails
                                                   can end as ERROR rather than FAIL, because
                                                   yosys-witness cannot convert its
                                                   counterexample, and it still fails make
                                                   formal
K-18  CI time above its aim                        The test command from a clean clone, pinned
                                                   to 2 cores of a machine that also ran a
                                                   synthesis, a layout and a second CI run,
                                                   passed in 4,407 s (make test 3,370 s wall
                                                   over 61 tests, make mutants 954 s, no proof
                                                   above 97 s), within the 90 minutes allowed
                                                   but above the 30 minutes that CI aims at.
                                                   On 8 cores with a second make test beside
                                                   it the command passed in 2,498 s, with no
                                                   proof above 117 s.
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
                                                   window at LEAD 4 (256-pixel lines)
                                                   underflowed at roll 4 and scale 0.8 (top-
                                                   counters_reduced before its lead was set to
                                                   8). Full-size lines give 12,288 pixels at
                                                   LEAD 4, and the reduced envelope of the
                                                   specification (section 18.3) uses LEAD 8
K-21  Reduced envelope narrower than full size     At LEAD 8 the reduced window underflows at
                                                   roll 10 degrees and scale 0.8 to 0.9 (seeds
                                                   181 and 977, first underflow at lines 41 to
                                                   49), because a set needs more than its 8
                                                   ways within 8 lines and the PREFETCHED cap
                                                   of 48 stops the walk. The specification
                                                   states the reduced envelope as roll up to 8
                                                   degrees. top-counters_reduced (roll 8 and
                                                   -8 at scale 0.8 and 1.3 on raw tiles, and
                                                   roll -7 and 4 on mixed tiles) passes
K-22  Unit layouts that leave logic out or pass    The sampler's window assembly (75,531
      40,000 cells                                 cells), the lookup outside its window stage
                                                   (about 66,300), the mesh walk's own logic
                                                   (24,600), the scan-ahead walk and probe
                                                   FIFO (about 19,700), the directory's fill-
                                                   request merge (about 2,300) and the
                                                   coordinate generator's delay lines, sums
                                                   and output FIFO sit in the bodies of split
                                                   units, not in submodules, so no unit layout
                                                   covers them. The decoder (83,869 cells),
                                                   compositor (53,598), mesh lane (53,553),
                                                   probe box (45,654) and directory half
                                                   (44,306 at the reduced size) are single
                                                   modules or near the limit and are laid out
                                                   whole. The reduced directory (90,906 cells)
                                                   is laid out as one of its halves. Cell
                                                   counts are from the flow's synthesis step
                                                   of each wrapper
K-23  Counter latency not specified                The interface specification (section 4.2.4)
                                                   gives no latency from an event to the count
                                                   that a read returns, so the top-level
                                                   checks allow 5 quads between a QUADS_OUT
                                                   read and the CNT_CLEAR write after it, a
                                                   figure taken from the clocks of the two APB
                                                   accesses
===== ============================================ ===========================================
