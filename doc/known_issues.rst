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
K-1   Release runs not completed                   make release holds four full-size cases
                                                   (roll 0, +10 and -10 degrees, and the lens
                                                   mesh with chromatic spread). None finished
                                                   three frames, so zero underflow over three
                                                   frames, amplification at most 1.15 and the
                                                   full-size accuracy run are not measured.
                                                   Partial runs on an older tree showed no
                                                   underflow through line 1,416 (roll 0) and
                                                   about line 950 (roll +10 and -10) of frame 0
K-2   Prefetched tiles evicted before first use    An unreferenced prefetched slot ages from
                                                   the line of its allocation, so in a set
                                                   with more than 8 live tiles it is the first
                                                   victim and is read again. In
                                                   top-pose_step_inside eye 1 frame 1 (roll
                                                   -10, scale 0.8, pose steps) the fetch
                                                   amplification is 1.698 against 1.15, with
                                                   no underflow. On an earlier tree the same
                                                   case underflowed at line 320
K-3   Layer read rate below the pixel budget for   The layer fetch sustains about DISP_HTOT / 48
      narrow rows                                  reads per line (4 at the 768 window), so rows
                                                   narrower than 16 quads can underflow inside
                                                   the 1,024-pixel budget. top-layer_overlap
                                                   fails (eye 1 underflows at line 303). With
                                                   every read at exactly 1 us even full 16-beat
                                                   rows fall short (4,307 and 7,361 compositor
                                                   wait clocks in a unit-layer_fetch variant)
K-4   Cache lookup rate below one quad per clock   unit-cache_rate: 0.987 quads per clock warm
      at the geometry limit                        and 0.919 cold at 2 texels across and 0.67
                                                   down, because line starts need up to 12
                                                   directory lookups. Listed as known failing
K-5   AXI port below one beat per clock at the     unit-axi_fill: 0.856 R beats per clock at
      worst latency                                150 ns to 1 us. The fill ring releases in
                                                   ticket order, so finished tiles wait behind
                                                   a slow head read. Completing fills out of
                                                   order needs a free-list ring and a change
                                                   to the ticket rule of the cache protocol
K-6   Set occupancy above the ways                 make occupancy fails: up to 10 live tiles in
                                                   one set of 8 ways with the identity mesh
                                                   (roll -9 to -6 degrees, scale 0.8 to 1.0),
                                                   and up to 633 live tiles for a half of 512
                                                   slots with the lens mesh. No candidate index
                                                   of the sweep fits 8 ways. Overflow costs
                                                   refetches, not data or progress
K-7   Synthesis and timing not completed           make synth exists (one eye and the shared
                                                   units separately, slang front end, -noabc,
                                                   ASAP7 macros) but no run finished. One eye
                                                   was still in technology mapping after 71
                                                   minutes at 4.2 GB, and a later run on a
                                                   lightly loaded machine was still in the
                                                   generic synthesis pass after 51 minutes,
                                                   so no cell, area or slack figure exists and
                                                   no path was fixed.
                                                   The whole top was not attempted. make pnr
                                                   does not exist
K-8   Coverage and formal targets not built        make coverage and make formal do not exist.
                                                   The properties are concurrent SVA in the
                                                   bound checkers only
K-9   Mutants m010 and m028 waived                 Equivalent, with the reason in each row of
                                                   the mutant table
K-10  Prefetch boxes with wide chromatic spread    The probe box covers the three channels
                                                   together and requests nothing when it spans
                                                   more than 8 x 8 tiles, which a lens mesh
                                                   whose channels part by more than about 40
                                                   pixels reaches. Wide spreads also fetch the
                                                   tiles between the channels
K-11  Prefetch after a drop or a restart           A prefetch that the directory drops for lack
                                                   of an eligible way is not asked for again,
                                                   so that tile is fetched on demand. After a
                                                   restart or a skip the walk makes about 6.5
                                                   output pixels per clock (7.8 steady), 1.6
                                                   times the sampler's peak rate. With mesh
                                                   cells shorter than about PREFETCH.LEAD + 2
                                                   lines the walk waits for mesh rows and its
                                                   lead falls short of PREFETCH.LEAD
K-12  Prefetch lead below 2,048 pixels at small    The lead is PREFETCH.LEAD lines, so LEAD 1
      LEAD settings                                or 2 on a 768-pixel line stays below 2,048
                                                   pixels. The default of 4 lines meets it
K-13  Layer FIFOs above the memory budget          240 Kbit per eye against about 190, because
                                                   a row is passed on only once its last read
                                                   has returned, so that a failed row can be
                                                   made transparent whole
K-14  Counters seen only by bounds                 HDR_ERRORS, LOOKUPS, LOOKUP_STALLS,
                                                   TICKET_WAITS and the PF counters are checked
                                                   at the top level against bounds and
                                                   relations only, because their exact values
                                                   are not observable at the ports. unit-cache
                                                   checks LOOKUPS, MISSES, PREFETCH_FILLS and
                                                   PF_LATE exactly
K-15  Murphi models at one set and near their      The message model with two sets did not
      time limit                                   finish within 10 minutes, so both models
                                                   keep one set. The pipeline model took 605 s
                                                   on a loaded machine against the 300 s limit
                                                   of make model (183 s when idle)
K-16  CI above its time aim                        .ci/run took 24 minutes on 8 cores against
                                                   an aim of ten (make test 1,042 s for 31
                                                   top-level cases of 2 to 4 frames, make
                                                   mutants 381 s). make test at JOBS=2 was not
                                                   timed, and its 7,546 CPU seconds suggest
                                                   about an hour on 2 cores
===== ============================================ ===========================================
