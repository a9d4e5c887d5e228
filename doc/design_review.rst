.. ============================================================================
.. design_review.rst : findings against the architecture and their cover
.. ============================================================================

=======================
Paita-LSR Design Review
=======================

1. Findings
===========

The architecture was reviewed before design work by reading concrete cases
through it. Each finding below has its failing case, its severity, the fix
that the design carries and the test or run that covers it. A cover that does
not exist yet is marked "not yet".

The findings are listed in the following table.

===== ==================================== ======== ==================================== ==========================================
ID    Failing case                         Severity Fix                                  Cover
===== ==================================== ======== ==================================== ==========================================
DR-1  A tile reached only through the      high     Table insertion sets a held bit,     make model (pa_lookup_pipe), cache unit
      recent-tile table is evicted while            its write-back clears it, victims    test with full sets and table-only
      a quad still needs it                         skip held slots                      references: not yet
DR-2  Header sectors thrash at roll 10     high     One-byte headers in 32-byte sectors  fetch-amplification measurement: not yet
      degrees                                       of 8 x 4 tiles, 128-sector header
                                                    cache, header prefetch
DR-3  Demand and prefetch allocate the     high     One in-order allocation stage per    make model (pa_lookup_pipe), cache unit
      same tile or victim in one set                half, merge on tile, replay on set,  test of demand and prefetch in
                                                    in-flight ways never victims         consecutive clocks: not yet
DR-4  Pin numbers wrap within a frame      medium   Pins as wide as a frame's quad       assertion of DR-1 over a frame of more
                                                    count, cleared by flush              than 8,192 quads: not yet
DR-5  An abort leaves stale layer quads    high     Frame start waits for every read,    top-level underflow test with an active
                                                    then clears layer FIFOs and row      layer: not yet (layers not built)
                                                    state
DR-6  A reset of one domain alone leaves   high     Crossings reset as a unit and held   unit-async_fifo, unit-sync; top-level
      the output FIFO pointers disagreeing          until both sides are out of reset    reset tests: not yet
DR-7  Resynchronization locks onto an      high     2-bit frame number in every entry,   top-level late-first-quad and eye
      aborted frame's start entry                   discard of other frames, wrong head  disable tests: not yet
                                                    at first active clock is underflow
DR-8  Error slots held for the frame       medium   Error slots and bad sectors are      top-level error-region test: not yet
      conflict with replacement                     replaced like any other
DR-9  A commit written in the swap cycle   medium   Swap tests the commit registered in  CPU-model commit sweep: not yet
      is lost                                       the previous cycle, APB set wins
DR-10 A pose step leaves a whole tile row  high     Commits restart the prefetcher, and  pose-step tests: not yet (prefetcher not
      to the two lines after the latch              the pose-change envelope is stated   built)
DR-11 Rounding homography and mesh         high     One exact floor of the sum through   coordinate generator unit test, accuracy
      separately misses accuracy                    Q = floor(64 N X / W)                test on noise: not yet
DR-12 A hashed set index crowds the live   high     Set index from the tile column,      make occupancy, fetch amplification:
      band into a few sets                          occupancy checked by script          not yet
DR-13 One pin write per clock gives half   medium   Each half takes one lookup and one   cache rate test at the geometry limit:
      rate at the geometry limit                    pin write per clock                  not yet
R2-1  Quads left in the compositor after   high     After an abort the compositor drops  top-level display reset test with frame
      a display reset enter the FIFO with           its pipeline and the FIFO takes no   number collision: not yet
      a colliding frame number                      write until the next flush, frame
                                                    number carried from the coordinate
                                                    generator
R2-2  Tile column mod sets leaves half     high     Set index floor(tx / 2) mod 64       make occupancy (both indices): not yet
      the sets of each half unused                  within each half
===== ==================================== ======== ==================================== ==========================================
