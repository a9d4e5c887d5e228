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
K-4   AXI port below one beat per clock at the     unit-axi_fill: 0.827 R beats per clock at
      worst latency                                150 ns to 1 us (0.856 before the layer
                                                   change altered the test's random traffic).
                                                   The fill ring releases in ticket order, so
                                                   finished tiles wait behind a slow head read
K-5   Tile ID check of unit-axi_fill depends on    unit-axi_fill checks that all 48 tile IDs
      the seed                                     are in flight at once. It reaches 48 at the
                                                   default seed but only 42 at seeds 2 and 3,
                                                   so the check is not a property of every
                                                   seed
K-6   Set occupancy above the ways                 make occupancy fails: up to 10 live tiles
                                                   in one set of 8 ways with the identity mesh
                                                   (roll -9 to -6 degrees, scale 0.8 to 1.0).
                                                   The replacement keeps the full-size roll
                                                   amplification at 1.004 to 1.079 (make
                                                   release), but a crowded set still costs
                                                   refetches
K-7   Synthesis of the final tree, layout and      make synth ran on the tree before the
      gate-level test                              directory split, the prefetch retry and the
                                                   layer reads per ID (pa_tile_dir,
                                                   pa_scan_ahead, pa_layer_fetch and pa_axi_rd
                                                   changed since). Those units were not
                                                   synthesized again, because one eye takes
                                                   2.7 hours. The whole top is not synthesized
                                                   (one eye and the shared units apart). make
                                                   pnr completed pa_frame_ctrl and pa_counters
                                                   clean. pa_shared_flat and pa_hdr_cache
                                                   passed global route on their second attempt
                                                   and then ran out of the 9 GB memory cap in
                                                   detailed route, after thousands of hold
                                                   buffers at RAM inputs driven straight from
                                                   ports, whose minimum input delay does not
                                                   include the launching clock's tree delay.
                                                   pa_fill_ring did not finish, and
                                                   pa_mesh_fetch and pa_out_fifo were not run.
                                                   Units
                                                   above 40,000 cells (coordinate generator,
                                                   directory, decoder, compositor, sampler and
                                                   others) are not laid out, because the RTL
                                                   has no size parameters for reduced layouts.
                                                   The gate-level test of a synthesized
                                                   netlist does not exist for the same reason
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
K-15  Directory write-back forwarding seen only by No unit test places a recent-table
      the checker                                  write-back in the same clock as a
                                                   prefetch's read stage. That path is checked only by the
                                                   directory checker in runs that happen to
                                                   reach it
K-16  Amplification at the lens limit              make release, release_lens_limit (tree
                                                   before the prefetch retry): eye 1 (roll
                                                   -10, scale 1.3, 5.75 pixels) read 1.147,
                                                   1.150 and 1.149 times its footprint, at the
                                                   target of 1.15
K-17  Formal proofs bounded or at reduced sizes    make formal proves the output FIFO (4
                                                   entries) and the fill path (ring of 3, tile
                                                   IDs 0 to 2) unbounded. The sample path
                                                   (queue of 2, tickets 2) is proved for order
                                                   to depth 20 and for its bound of 36 clocks
                                                   to depth 48, and the directory (one half, 2
                                                   sets of 8 ways, because the read stage's
                                                   pin tree fixes 8 ways) to depth 30, where
                                                   the first replacement of a valid tile falls
                                                   at clock 21. abc pdr did not finish on
                                                   these two within 10 minutes. The output
                                                   FIFO proof leaves out an entry four frames
                                                   old whose 2-bit frame number has come
                                                   round. A read engine that ignores its own
                                                   busy-ID table is not caught, because the
                                                   ring and header cache never reuse a tag
                                                   early
K-18  CI time on 2 cores                           The final test command, with make coverage,
                                                   took 1,059 s from a clean clone on 8 cores
                                                   with other runs beside it, within the 30
                                                   minutes that CI aims at. On 2 cores it was
                                                   measured only before make coverage joined
                                                   it (make coverage itself takes about 2 s on
                                                   the same data files): 2,994 s pinned to 2
                                                   cores of a loaded machine, within the 90
                                                   minutes allowed
===== ============================================ ===========================================
