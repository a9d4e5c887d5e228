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
K-1   Underflow with the representative lens mesh  make release, release_lens (lens mesh
      at full size                                 0.013 with chromatic spread 0.375, three
                                                   frames): one underflow per eye in every
                                                   frame, eye 0 at line 0 and eye 1 at lines
                                                   356, 324 and 288. One output line of eye 0
                                                   needs 1,062 distinct tiles against 1,024
                                                   slots and the 768-slot cap before the first
                                                   demand lookup, which is the capacity limit
                                                   of the specification (section 17.7). Every
                                                   frame aborts, so its amplification cannot be
                                                   measured. This run was made on the tree
                                                   before the raster-position replacement and
                                                   was not repeated
K-2   Full-size accuracy run uses a milder lens    release_accuracy uses lens mesh 0.010 with
      mesh                                         chromatic spread 0.1, because the mesh of
                                                   K-1 underflows in the first line
K-3   Amplification after a pose step              top-pose_step_inside eye 1 frame 1 reads
                                                   1.610 times its footprint. 4,304 of its
                                                   4,413 twice-read tiles are read again 250
                                                   to 300 lines later, because the pose step
                                                   moves the source window back over rows read
                                                   earlier in the frame. The specification
                                                   bounds amplification for steady motion only
                                                   (section 16.3)
K-4   Layer read rate below the pixel budget for   The layer fetch sustains about DISP_HTOT / 48
      narrow rows                                  reads per line (4 at the 768 window), so rows
                                                   narrower than 16 quads can underflow inside
                                                   the 1,024-pixel budget. top-layer_overlap
                                                   fails (eye 1 underflows at line 303). A fix
                                                   needs longer layer bursts or several reads
                                                   per AXI ID
K-5   Cache lookup rate below one quad per clock   unit-cache_rate: 0.987 quads per clock warm
      at the geometry limit                        and 0.933 cold at 2 texels across and 0.67
                                                   down, because line starts need up to 12
                                                   directory lookups. Listed as known failing
K-6   AXI port below one beat per clock at the     unit-axi_fill: 0.856 R beats per clock at
      worst latency                                150 ns to 1 us. The fill ring releases in
                                                   ticket order, so finished tiles wait behind
                                                   a slow head read. Completing fills out of
                                                   order needs a free-list ring and a change
                                                   to the ticket rule of the cache protocol
K-7   Set occupancy above the ways                 make occupancy fails: up to 10 live tiles in
                                                   one set of 8 ways with the identity mesh
                                                   (roll -9 to -6 degrees, scale 0.8 to 1.0),
                                                   and up to 633 live tiles for a half of 512
                                                   slots with the lens mesh. The replacement
                                                   keeps the amplification of the full-size
                                                   roll runs at 1.004 to 1.079 (make release),
                                                   but a crowded set still costs refetches
K-8   Final directory not synthesized, no layout   make synth maps one eye and the shared units
                                                   separately, not the whole top. The eye
                                                   figure of make synth is of an earlier tree,
                                                   and the assembled figure of the select stage
                                                   is not a make synth run. The directory with
                                                   raster-position stamps (10 more flops per
                                                   slot, 22-bit stamp compares in the read
                                                   stage) was not synthesized, because the
                                                   directory alone spends 34 to 40 minutes in
                                                   ABC. All figures are before placement with
                                                   data pins only. make pnr and the gate-level
                                                   test of the netlist do not exist
K-9   Coverage and formal targets not built        make coverage and make formal do not exist.
                                                   The properties are concurrent SVA in the
                                                   bound checkers only
K-10  Mutants m010 and m028 waived                 Equivalent, with the reason in each row of
                                                   the mutant table
K-11  Prefetch boxes with wide chromatic spread    The probe box covers the three channels
                                                   together and requests nothing when it spans
                                                   more than 8 x 8 tiles, which a lens mesh
                                                   whose channels part by more than about 40
                                                   pixels reaches. Wide spreads also fetch the
                                                   tiles between the channels
K-12  Dropped prefetch not requested again         The directory reports a prefetch that it
                                                   drops (section 14.8.2), but the generator
                                                   does not read the report yet, so that tile
                                                   is fetched on demand. unit-scan_ahead_drops
                                                   fails (2,793 footprint tiles not requested
                                                   with 10 % of first acceptances dropped).
                                                   After a restart or a skip the walk makes
                                                   about 6.5 output pixels per clock. With mesh
                                                   cells shorter than about PREFETCH.LEAD + 2
                                                   lines the walk waits for mesh rows and its
                                                   lead falls short of PREFETCH.LEAD
K-13  Prefetch lead set in lines                   The lead is PREFETCH.LEAD lines. LEAD 1 or 2
                                                   on a 768-pixel line stays below 2,048
                                                   pixels, and at full size LEAD 1 (3,072
                                                   pixels) underflows at roll 0, scale 0.8,
                                                   where a new tile row enters (release_band at
                                                   LEAD 1). The reset value of 4 meets the
                                                   targets in every run
K-14  Layer FIFOs above the memory budget          240 Kbit per eye against about 190, because
                                                   a row is passed on only once its last read
                                                   has returned, so that a failed row can be
                                                   made transparent whole
K-15  Counters seen only by bounds                 HDR_ERRORS, LOOKUPS, LOOKUP_STALLS,
                                                   TICKET_WAITS and the PF counters are checked
                                                   at the top level against bounds and
                                                   relations only, because their exact values
                                                   are not observable at the ports. unit-cache
                                                   checks LOOKUPS, MISSES, PREFETCH_FILLS and
                                                   PF_LATE exactly
K-16  Murphi models cut down                       Both models keep one set, because the
                                                   message model with two sets did not finish
                                                   within 10 minutes. The pipeline model keeps
                                                   2 queued quads (3,724,963 states, 673 s on
                                                   one thread on a loaded machine, against the
                                                   300 s limit of make model); with 3 it passed
                                                   7.4 million states without error and was
                                                   stopped after 27 minutes
K-17  CI above its time aim                        make test was measured at 739 s on 8 cores
                                                   (3,574 CPU seconds) and .ci/run at 956 s,
                                                   with release simulations beside it, against
                                                   an aim of ten minutes. make test with JOBS=2
                                                   took 2,161 s
K-18  Full-size runs with the final directory      The three-frame roll runs with the
      stopped in frame 2                           raster-position replacement (make release,
                                                   release_roll_plus10 and release_roll_minus10)
                                                   were stopped in frame 2, so they show no
                                                   underflow and amplification of at most 1.079
                                                   over frames 0 and 1 only. The three-frame
                                                   runs of every roll completed on the tree
                                                   before that change (no underflow, eye 0 at
                                                   scale 0.8 reads 1.360 at +10 and 1.418 at -10
                                                   times its footprint). release_roll0 with
                                                   the final directory was stopped in frame 2
                                                   too, with no underflow in frames 0 and 1
                                                   and its amplification not computed
===== ============================================ ===========================================
