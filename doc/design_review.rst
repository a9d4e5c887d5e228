.. ============================================================================
.. design_review.rst : findings against the architecture and their cover
.. ============================================================================

=======================
Paita-LSR Design Review
=======================

1. Findings
===========

The architecture was reviewed before design work by reading concrete cases
through it. A second reading of the architecture and the requirements added
the findings R2-1 and R2-2, and a reading of the later changes (dropped
prefetches offered again, layer reads limited by bytes, the capacity limit
of a lens mesh) added DR-16 to DR-19. The proofs, the unit tests and the reduced build
added DR-20 to DR-22. Each finding below has its failing case, its
severity, the fix that the design carries and the test or run that covers it.
Test names are entries of dv/tests.list. A cover that does not exist yet is
marked "not yet", and the known-issues list gives the reason.

The findings are listed in the following table.

===== ==================================== ======== ==================================== ==========================================
ID    Failing case                         Severity Fix                                  Cover
===== ==================================== ======== ==================================== ==========================================
DR-1  A tile reached only through the      high     Table insertion sets a held bit,     make model (lookup pipeline model),
      recent-tile table is evicted while            its write-back clears it, victims    unit-cache (full_set, full_set_random,
      a quad still needs it                         skip held slots                      assertion that no victim is held or
                                                                                         pinned)
DR-2  Header sectors thrash at roll 10     high     One-byte headers in 32-byte sectors  top-roll10_s08_raw, top-roll10_s13_raw
      degrees                                       of 8 x 4 tiles, 128-sector header    (amplification at roll 10 on the 768
                                                    cache, header prefetch               window), full size: not yet (make
                                                                                         release did not complete)
DR-3  Demand and prefetch allocate the     high     One in-order allocation stage per    make model (lookup pipeline model),
      same tile or victim in one set                half, merge on tile, hold on set,    unit-cache (demand_prefetch)
                                                    in-flight ways never victims
DR-4  Pin numbers wrap within a frame      medium   Pins as wide as a frame's quad       unit-cache (frame of 10,240 quads with
                                                    count, cleared by flush              the victim assertion)
DR-5  An abort leaves stale layer quads    high     Frame start waits for every read,    unit-layer_fetch (16 aborts with reads
                                                    then clears layer FIFOs and row      in flight), top-err_stall_layers
                                                    state                                (underflow with active layers),
                                                                                         top-resetl_disp, top-resetl_core,
                                                                                         next frame exact
DR-6  A reset of one domain alone leaves   high     Crossings reset as a unit and held   unit-async_fifo, unit-sync,
      the output FIFO pointers disagreeing          until both sides are out of reset    unit-out_fifo, top-reset_core,
                                                                                         top-reset_disp, top-resetl_core,
                                                                                         top-resetl_disp
DR-7  Resynchronization locks onto an      high     2-bit frame number in every entry,   unit-out_fifo, top-late_first_quad,
      aborted frame's start entry                   discard of other frames, wrong head  top-eye_toggle, top-pose_step_outside
                                                    at first active clock is underflow
DR-8  Error slots held for the frame       medium   Error slots and bad sectors are      unit-hdr_cache, unit-axi_fill,
      conflict with replacement                     replaced like any other              top-tile_error, top-err_tile_data,
                                                                                         top-err_header, top-err_hdr_pending,
                                                                                         top-soak_errors
DR-9  A commit written in the swap cycle   medium   Swap tests the commit registered in  unit-regs (commit sweep),
      is lost                                       the previous cycle, APB set wins     top-commit_sweep
DR-10 A pose step leaves a whole tile row  high     Commits restart the prefetcher, and  top-pose_step_inside, top-pose_random,
      to the two lines after the latch              the pose-change envelope is stated   top-pose_step_outside, top-roll0_raw,
                                                                                         unit-scan_ahead (restart on commit)
DR-11 Rounding homography and mesh         high     One exact floor of the sum through   unit-coord_gen (exact against double
      separately misses accuracy                    Q = floor(64 N X / W)                precision with meshes and chromatic
                                                                                         offsets), top-warp_roll
DR-12 A hashed set index crowds the live   high     Set index from the tile column,      make occupancy (fails, see known
      band into a few sets                          occupancy checked by script          issues)
DR-13 One pin write per clock gives half   medium   Each half takes one lookup and one   unit-cache_rate (known failing, 0.987
      rate at the geometry limit                    pin write per clock                  quads per clock)
R2-1  Quads left in the compositor after   high     After an abort the compositor drops  unit-compositor (abort in traffic),
      a display reset enter the FIFO with           its pipeline and the FIFO takes no   top-reset_disp_number (reset in a
      a colliding frame number                      write until the next flush, frame    frame numbered 0)
                                                    number carried from the coordinate
                                                    generator
R2-2  Tile column mod sets leaves half     high     Set index floor(tx / 2) mod 64       make occupancy (reports both indices)
      the sets of each half unused                  within each half
DR-14 A column-only set index crowds the   high     Set index (floor(tx / 2) + ty) mod   make occupancy over roll -10 to +10
      border column in clamp mode: 18 live          64 in the RTL and the occupancy      (fails, 10 live tiles of 8 ways),
      tiles in one 8-way set at scale 0.8           script, 8 to 10 live tiles per set   make release (release_roll_plus10,
      and roll 10 degrees                                                                release_roll_minus10 at scale 0.8, not
                                                                                         completed)
DR-15 The chromatic spread of a lens mesh  medium   None in the organization, because    make release (release_lens, not
      exceeds the capacity of a half: 633           the cache size is fixed. Refetches   completed), make occupancy (reports
      live tiles for 512 slots                      cost amplification, never data or    the lens mesh)
                                                    progress, and the specification
                                                    states the limit
DR-16 The capacity limit of a lens mesh    high     The limit is derived with the lead   make occupancy (lens sweep),
      left out the prefetch lead: at roll           included and stated in the           make release (release_lens_limit and
      0, scale 0.8, lead 4 and 5 pixels             specification's envelopes, with its  release_lens_roll0 at the limit,
      between red and blue, three tile              roll, scale and lead                 release_lens beyond it)
      rows (576 tiles a half) are live at
      every tile-row change
DR-17 A layer FIFO of 1 us is shorter than medium   FIFOs hold whole 256-quad pieces     unit-layer_fetch (rows of every width
      a row that the budget allows, and a           and errors are judged per piece.     class, errors on the last read of a
      read error on the row's tail arrives          Several reads in flight per layer    piece), top-layer_wide,
      after its first quads were blended            on its own ID, limited by FIFO room  top-layer_piece_error
DR-18 The retry of a dropped prefetch      low      The drop reports the newest pin of   unit-scan_ahead_drops (drops at the
      never fires at the shortest lead,             its set, and the retry is due when   minimum lead)
      because demand passes the probe               the retire count passes it
      before it advances a line
DR-19 The retry buffer outlives the frame, low      The buffer is emptied at the flush,  unit-scan_ahead_drops (drops pending
      the abort and a restart of the walk,          an abort, a restart and a skip, and  at frame end, at an abort and at a
      so an old tile holds a way for a              reports of lookups made before such  pose commit), checker assertion of no
      whole frame                                   a move are ignored                   retry across a flush or restart
DR-20 Display restarts sooner than a frame medium   A frame start at least 300 display   unit-out_fifo (number come round with 256
      bring the 2-bit frame number of an            clocks after the previous one is a   or more quads queued), wrap_short task of
      entry still queued in the output              rule for software (interface         the output FIFO harness (run by hand)
      FIFO round, and the entry is shown            specification, section 12). Static
      in the new frame                              legal timing never reaches the case
DR-21 A client presents an AXI ID whose    low      The request waits until that read    make formal (fill_busy), unit-axi_fill
      read is still outstanding, so two             has delivered its last beat, and     (busy-tag phase)
      reads of one tile or header ID could          other clients are granted meanwhile
      be in flight                                  (section 11)
DR-22 On a short line the walk, held       low      None in the walk. The minimum lead   top-counters_reduced
      PREFETCH.LEAD lines past a demand             holds only when LEAD 4 DISP_HACT >=
      position that waits for a slice               2,048 (section 14.8.3), and the
      latch, leads by less than 2,048               reduced envelope uses LEAD 8
      pixels, and a tile row needed after           (section 18.3)
      the latch arrives late
===== ==================================== ======== ==================================== ==========================================
