.. ============================================================================
.. known_issues.rst : open items, missed targets and unbuilt features
.. ============================================================================

=======================
Paita-LSR Known Issues
=======================

1. Open Items
=============

Each item below is a missed target, a failing test, a feature that is not
built or a weakness found by analysis. Figures name the make target or test
that measured them.

The items are listed in the following table.

===== ============================================ ===========================================
ID    Item                                         Reason and figure
===== ============================================ ===========================================
K-1   Scan-ahead prefetcher (pa_scan_ahead) not    Nothing is prefetched, and the header
      built                                        prefetch port of the header cache is idle.
                                                   The demand path alone must fetch a tile row
                                                   inside the 2-line pose lead, so the CI cases
                                                   run with 40 to 160 ns of AXI latency instead
                                                   of 150 ns to 1 us. At 150 ns to 1 us the
                                                   first line of a 768 x 768 identity frame
                                                   underflows (seen in a top-level run of
                                                   identity_modes)
K-2   Layer fetch (pa_layer_fetch) not built       The compositor's blend datapath is tested
                                                   in unit-compositor only. An enabled layer
                                                   never delivers quads, so the eye stalls and
                                                   underflows. LAYERn_CTRL must stay clear
K-3   Release tests not run                        Zero underflow over three full-size frames,
                                                   fetch amplification at most 1.15 and the
                                                   full-size accuracy run need the prefetcher
                                                   and were not run
K-4   Cache lookup rate below one quad per clock   unit-cache_rate: 0.987 quads per clock warm
      at the geometry limit                        and 0.955 cold at 2 texels across and 0.67
                                                   down, because line starts need up to 12
                                                   directory lookups. Listed as known failing
K-5   AXI port below one beat per clock at the     unit-axi_fill: 0.860 R beats per clock at
      worst latency                                150 ns to 1 us (1.000 at 150 to 310 ns). The
                                                   48-entry fill ring releases in ticket order,
                                                   so finished tiles wait behind a slow head
                                                   read and the ring is full 65 % of the time
K-6   Set occupancy above the ways                 make occupancy fails: up to 22 live tiles
                                                   in one set of 8 ways at roll 10 degrees and
                                                   scale 0.8, and up to 633 live tiles for a
                                                   half of 512 slots with the chromatic spread
                                                   at the top and bottom of the frame. Overflow
                                                   costs refetches, not data. Set index,
                                                   prefetch lead and cache size are open
K-7   Header cache debug readback                  The HDR_CACHE target of the debug window
                                                   completes with ERR
K-8   Timing not closed                            No synthesis or layout run was made (make
                                                   synth and make pnr do not exist yet), so
                                                   320 MHz on ASAP7 is not shown
K-9   Coverage and formal targets not built        make coverage and make formal do not exist
                                                   yet. The properties are concurrent SVA in
                                                   the bound checkers only
K-10  Mutants m010 and m028 waived                 Equivalent, with the reason in each row of
                                                   the mutant table
K-11  Counters LOOKUPS, MISSES, PREFETCH_FILLS     Two events in one clock are counted over
      lag                                          two clocks, so these counters can lag while
                                                   the lookup runs at full rate
K-12  Murphi models at one set                     The message model with two sets did not
                                                   finish within 10 minutes, so both models
                                                   keep one set
K-13  CI above its time aim                        make lint elab test mutants takes about 21
                                                   minutes on 8 cores against an aim of ten
===== ============================================ ===========================================
