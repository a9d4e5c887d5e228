.. ============================================================================
.. design_review.rst : findings against the architecture and their cover
.. ============================================================================

=======================
Paita-LSR Design Review
=======================

1. Findings
===========

The architecture was reviewed before design work by reading concrete cases
through it, which gave DR-1 to DR-13. A second reading of the architecture
and the requirements added R2-1 and R2-2, and a later reading added DR-14
and DR-15. A reading of the changes that followed (dropped prefetches offered
again, layer reads limited by bytes, the capacity limit of a lens mesh)
added DR-16 to DR-19. DR-20 to DR-22 were found by the proofs, the unit tests
and the reduced build.

Each finding below has its failing case, its severity, the fix that the
design carries and the tests or runs that cover it. Test names are entries
of dv/tests.list, release runs are cases of make release, and the proofs are
tasks of make formal. The test plan describes what each of them drives and
checks. Where a run reports a figure without checking it against a limit,
the cover says so.

The findings are listed in the following table.

===== ==================================== ======== ==================================== ==================================================
ID    Failing case                         Severity Fix                                  Cover
===== ==================================== ======== ==================================== ==================================================
DR-1  A tile reached only through the      high     Table insertion sets a held bit, its make model (lookup pipeline model), make formal
      recent-tile table is evicted while a          write-back clears it, victims skip   (tile_dir), unit-cache (full_set, in which one
      quad still needs it                           held slots                           tile stays only in the table while its set
                                                                                         overflows and must be fetched once, and
                                                                                         full_set_random), with the checker assertions that
                                                                                         no victim is held or pinned
DR-2  Header sectors thrash at roll 10     high     One-byte headers in 32-byte sectors  make release (release_roll_plus10,
      degrees                                       of 8 x 4 tiles, 128-sector header    release_roll_minus10 and release_band,
                                                    cache, header prefetch               amplification with header bytes checked against
                                                                                         1.15), top-roll10_s08_raw and top-roll10_s13_raw
                                                                                         (the same limit on the 768 window, checked per frame)
DR-3  Demand and prefetch allocate the     high     One in-order allocation stage per    make model (lookup pipeline model), make formal
      same tile or victim in one set                half, merge on tile, hold on set,    (tile_dir), unit-cache (demand_prefetch, in which
                                                    in-flight ways never victims         prefetches echo demand lookups on the same tile
                                                                                         and on nearby rows, and merges and holds must
                                                                                         occur), unit-cache (demand_prefetch_set, a demand
                                                                                         and a prefetch of two tiles of one set in
                                                                                         consecutive clocks, with holds in both orders)
DR-4  Pin numbers wrap within a frame      medium   Pins as wide as a frame's quad       unit-cache (frame, 10,240 quads), every top-level
                                                    count, cleared by flush              case of 768 lines and make release, all with the
                                                                                         victim assertions of DR-1
DR-5  An abort leaves stale layer quads    high     Frame start waits for every read,    unit-layer_fetch (aborts with up to 16 reads in
                                                    then clears layer FIFOs and row      flight on one ID, each followed by a checked
                                                    state                                frame), top-err_stall_layers and
                                                                                         top-err_stall_frame0 (underflow with layers
                                                                                         active, next frame checked against the model),
                                                                                         top-resetl_core, top-resetl_disp
DR-6  A reset of one domain alone leaves   high     Crossings reset as a unit and held   unit-async_fifo, unit-sync, unit-out_fifo,
      the output FIFO pointers disagreeing          until both sides are out of reset    top-reset_core, top-reset_disp, top-resetl_core,
                                                                                         top-resetl_disp (each reset alone in a frame, an
                                                                                         access in the first clock after it, next frame
                                                                                         checked against the model)
DR-7  Resynchronization locks onto an      high     2-bit frame number in every entry,   unit-out_fifo, top-late_first_quad (first quad
      aborted frame's start entry                   discard of other frames, wrong head  late, underflow, next frame exact), top-eye_toggle
                                                    at first active clock is underflow   (eye disabled and enabled again after frame
                                                                                         start), top-pose_step_outside (underflow, next
                                                                                         frame exact)
DR-8  Error slots held for the frame       medium   Error slots and bad sectors are      unit-hdr_cache (bad sector with merged fills, then
      conflict with replacement                     replaced like any other              evicted and read again), unit-cache (failing tiles
                                                                                         in full_set_random), unit-axi_fill,
                                                                                         top-tile_error, top-err_tile_data, top-err_header,
                                                                                         top-err_hdr_pending, top-soak_errors (error ranges
                                                                                         for a whole frame on tile data and headers)
DR-9  A commit written in the swap cycle   medium   Swap tests the commit registered in  unit-regs (commit sweep), top-commit_sweep
      is lost                                       the previous cycle, APB set wins
DR-10 A pose step leaves a whole tile row  high     Commits restart the prefetcher, and  top-pose_step_inside (steps at frame start and at
      to the two lines after the latch              the pose-change envelope is stated   slice starts inside the envelope, every frame
                                                                                         exact), top-pose_step_outside (steps outside it,
                                                                                         underflow as specified), top-pose_random,
                                                                                         unit-scan_ahead (restart on commit)
DR-11 Rounding homography and mesh         high     One exact floor of the sum, formed   unit-coord_gen (exact against double precision
      separately misses accuracy                    through Q = floor(64 N X / W)        with meshes and chromatic offsets), top-warp_roll
                                                                                         (noise with a lens mesh and chromatic offsets,
                                                                                         accuracy target checked), make release
                                                                                         (release_accuracy)
DR-12 A hashed set index crowds the live   high     Set index from the tile column,      make occupancy (fails, see known issues), make
      band into a few sets                          occupancy checked by script (since   release (release_roll0, release_roll_plus10,
                                                    replaced, see R2-2 and DR-14)        release_roll_minus10, amplification checked
                                                                                         against 1.15), top-roll0_raw, top-roll10_s08_raw,
                                                                                         top-roll10_s13_raw (amplification checked too)
DR-13 One pin write per clock gives half   medium   Each half takes one lookup and one   unit-cache_rate (quads per clock at the geometry
      rate at the geometry limit                    pin write per clock                  limit, known failing)
R2-1  Quads left in the compositor after a high     After an abort the compositor drops  unit-compositor (abort in traffic),
      display reset enter the FIFO with a           its pipeline and the FIFO takes no   top-reset_disp_number (reset in a frame numbered
      colliding frame number                        write until the next flush, frame    0)
                                                    number carried from the coordinate
                                                    generator
R2-2  Tile column mod sets leaves half the high     Set index floor(tx / 2) mod 64       make occupancy (reports this index beside the one
      sets of each half unused                      within each half (since extended by  now used), unit-cache (full_set, whose tiles are
                                                    DR-14)                               placed by the index of the RTL)
DR-14 A column-only set index crowds the   high     Set index (floor(tx / 2) + ty) mod   make occupancy over roll -10 to +10 (fails, see
      border column in clamp mode: 18 live          64 in the RTL and the occupancy      known issues), make release (release_roll_plus10
      tiles in one 8-way set at scale 0.8           script, 8 to 10 live tiles per set   and release_roll_minus10, eye 0 at scale 0.8, no
      and roll 10 degrees                                                                underflow over three frames and amplification
                                                                                         against 1.15 checked)
DR-15 The chromatic spread of a lens mesh  medium   None in the organization, because    make occupancy (lens sweep), make release
      exceeds the capacity of a half: 633           the cache size is fixed, and the     (release_lens, beyond the limit, underflows
      live tiles for 512 slots                      specification states the limit. The  reported)
                                                    claim that refetches cost only
                                                    amplification was withdrawn by DR-16
DR-16 The capacity limit of a lens mesh    high     The limit is derived with the lead   make occupancy (lens sweep), make release
      left out the prefetch lead: at roll           included and stated in the           (release_lens_limit, no underflow over three
      0, scale 0.8, lead 4 and 5 pixels             specification's envelopes, with its  frames at the limit, release_lens_roll0 with eye 0
      between red and blue, three tile              roll, scale and lead                 at the limit and eye 1 beyond it, release_lens
      rows (576 tiles a half) are live at                                                beyond it). The runs beyond the limit fail their
      every tile-row change                                                              check of no underflow, see known issues
DR-17 A layer FIFO of 1 us is shorter than medium   FIFOs hold whole 256-quad pieces and unit-layer_fetch (rows of every width class,
      a row that the budget allows, and a           errors are judged per piece. Several errors on the last read of a piece),
      read error on the row's tail arrives          reads in flight per layer on its own top-layer_wide, top-layer_piece_error,
      after its first quads were blended            ID, limited by FIFO room             top-layer_cross
DR-18 The retry of a dropped prefetch      low      The drop reports the newest pin of   unit-scan_ahead_drops (drops_lead3, at the
      never fires at the shortest lead,             its set, and the retry is due when   smallest lead that covers 2,048 pixels)
      because demand passes the probe               the retire count passes it
      before it advances a line
DR-19 The retry buffer outlives the frame, low      The buffer is emptied at the flush,  unit-scan_ahead_drops (drops_end, drops_abort and
      the abort and a restart of the walk,          an abort, a restart and a skip, and  drops_commit, each with entries cleared), checker
      so an old tile holds a way for a              reports of lookups made before such  assertion of no retry across a flush or restart
      whole frame                                   a move are ignored
DR-20 Display restarts sooner than a frame medium   A frame start at least 300 display   unit-out_fifo (number come round with 256 or more
      bring the 2-bit frame number of an            clocks after the previous one is a   quads queued), wrap_short task of the output FIFO
      entry still queued in the output              rule for software (interface         proof (run by hand, not by make formal)
      FIFO round, and the entry is shown            specification, section 12). Static
      in the new frame                              legal timing never reaches the case
DR-21 A client presents an AXI ID whose    low      The request waits until that read    make formal (fill_busy, every ID pool),
      read is still outstanding, so two             has delivered its last beat, and     unit-axi_fill (busy-tag phase, mesh and debug
      reads of one tile or header ID could          other clients are granted meanwhile  tags)
      be in flight                                  (interface specification, section
                                                    11)
DR-22 On a short line the walk, held       low      None in the walk. The minimum lead   top-counters_reduced (reduced window at LEAD 8, no
      PREFETCH.LEAD lines past a demand             holds only when LEAD 4 DISP_HACT >=  underflow)
      position that waits for a slice               2,048 (interface specification,
      latch, leads by less than 2,048               section 14.8.3), and the reduced
      pixels, and a tile row needed after           window cases use LEAD 8 (section
      the latch arrives late                        18.3)
===== ==================================== ======== ==================================== ==================================================
