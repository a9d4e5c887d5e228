# Paita-LSR

Paita-LSR is a dual-eye late-stage reprojection engine for a mixed-reality
headset SoC. For each eye it reads a compressed RGB10 eye buffer as 8 x 8 tiles
over a 256-bit AXI4 read manager, maps every output pixel through a per-slice
homography and a per-channel lens mesh, filters the source bilinearly,
composites head-locked layers, dithers to the panel depth and streams four
pixels per display clock to the panel. The core clock is 320 MHz and the
display clock 232 MHz. The target library is ASAP7 with SRAM macros.

This tree is a release candidate and is not yet release 1.0, because make
pnr has not laid out every unit clean (known issues K-7) and one pose misses
the fetch amplification target (K-6). Of the release checks, make lint, make
elab, make test, make coverage, make formal and make mutants pass on this
tree, and make gates passes on the netlist of this tree's RTL (section
Layout). The crowded-pose release cases ran on a tree whose RTL differs from
this one only in an equal form of the read engine's busy term. The other
release cases and make synth passed on earlier trees of the design, as the
tables below state, and have not run since. The
port, register and data-format specification is doc/interface.rst, the
review findings and the tests that cover them are in doc/design_review.rst,
and doc/known_issues.rst lists what is still open.

## Block diagram

```
   APB4 ---> pa_regs (shadow sets, pose mailbox and table, counters, debug window)

   per eye (pa_eye)
                 +--> pa_fill_ring --> pa_decomp --> pa_tile_store
                 |                                        |
                 +--> pa_hdr_cache <--------+             v
                 |                          |        pa_sampler <-------------+
   AXI4 <--> pa_axi_rd                      |             |                   |
                 |                          |             v                   |
                 +--> pa_layer_fetch -------|------> pa_compositor            |
                 |                          |             |                   |
                 +--> pa_mesh_fetch         |             v                   |
                          |   |             |        pa_out_fifo --> pixels   |
                          |   +------> pa_scan_ahead      ^                   |
                          v                 |  ^     pa_disp_timing           |
                     pa_coord_gen ----------|--+--> pa_tile_lookup --> pa_sample_queue
                                            |              |
                                            +-----> pa_tile_dir (tickets, pins)
```

## Features

The block as built has the following features.

- Two independent eye pipelines with flat AXI4 read managers (256-bit data,
  40-bit address, 6-bit ID, AR and R only), one APB4 register port, one level
  interrupt per eye and two 4-pixel-per-clock RGB 10:10:10 streams in the
  display clock domain.
- Shadowed per-frame configuration with a commit bit, a per-eye pose mailbox
  and a two-entry latched-pose table loaded per 32-line slice.
- Compressed eye buffers of 8 x 8 tiles (constant, base plus residual, raw),
  a non-blocking 128-sector header cache, a 48-entry fill ring that completes
  fills in ticket order and a decoder at one tile per 8 clocks or better.
- A 1,024-tile decompressed cache per eye in two halves of 64 sets x 8 ways,
  indexed by (floor(tx / 2) + ty) mod 64, with pins, held bits, merge and
  replay, and a banked store that serves the 12 channel footprints of a quad
  in one clock. The directory selects the set a clock ahead of the tag match,
  with same-clock writes forwarded, and replaces by raster position, so that a
  prefetched tile stays until demand reaches it.
- A scan-ahead prefetcher per eye that walks the output raster up to
  PREFETCH.LEAD lines (4 by default) ahead of the demand path at one 8-pixel
  probe per clock, with its own coarse mapping and mesh reads, duplicate
  filters, header prefetch, restart on a pose commit and skip forward. A
  prefetch that the directory drops is offered once more when the pins of
  its set have retired, from a retry buffer of 4 entries per half.
- Exact coordinates: homography plus per-channel lens mesh, floored once to
  1/64 pixel through a pipelined reciprocal with remainder correction.
- Bilinear filtering with clamp or border color, three head-locked layers
  read row by row into per-layer FIFOs of 384 quads, each layer with up to 16
  reads in flight on its own AXI ID, within a budget of 1,024 visible layer
  pixels per line at full-size timing, and blended with premultiplied alpha,
  4 x 4 ordered dither to 10, 8 or 6 bits, dual-clock output FIFOs with
  underflow substitution and resynchronization by frame number.
- Performance and error counters that count every event, several of one
  clock together, and return it to APB reads from the third core clock after
  the clock that raises it, and a debug window onto memory, the tile store,
  the directory and the header cache.
- A reduced build, selected by the define PA_REDUCED, with a 128-tile cache
  per eye, 32 tile reads in flight, a 32-sector header cache, 192-quad layer
  FIFOs and lines of up to 512 pixels, for unit layouts and the gate-level
  test. Ports, registers and behaviour are those of the full size. The
  specification gives its values, the frames that fit and the frames that its
  cases run, and it specifies no underflow envelope for it.

- A lens mesh with lateral chromatic correction is supported up to a
  vertical red-to-blue separation of 5.75 source pixels at the top and bottom
  of the output's center column (radial mesh of 40 source pixels at the
  corners, default prefetch lead). The tightest pose is roll 0 at scale 1.0,
  where a cache half then holds up to 510 of its 512 tiles. Beyond that,
  tiles are fetched again at every tile-row change and the eye can
  underflow. The specification states the limit in its envelopes.

doc/known_issues.rst lists every open item, missed target and check that was
not run.

## Measured results

The top-level cases run 768 x 768 windows at the full-size ratio of core
clocks per active quad (192 active quads in 195-clock lines, 28 blanking
lines) with AXI latency drawn uniformly from 150 ns to 1 us with reordering
and interleave. Cases that need no full frame (resets, errors, layers,
counters, commit and pose sweeps) use 256-line windows of the same timing and
say so in their files. The release runs use the full 3072 x 3072 size at the
3120 x 3100 total timing. The target column holds the specification's figure.

The results are listed in the following table.

| Measurement | Result | Target | Measured by |
|---|---|---|---|
| Identity pose, constant, base-plus-residual and raw tiles, both eyes | bit-exact, no underflow | bit-exact | top-identity_modes |
| Roll up to 10 degrees, scale 0.8 and 1.3, perspective, lens mesh with chromatic spread, noise and testsrc2 content | 100.0 % of channels within 1 LSB, largest error 0 LSB | 99.9 % within 1 LSB, never over 2 LSB | top-warp_roll |
| All-raw tiles at roll 0 scale 0.8, roll +10 and -10 at scale 0.8 and 1.3 | no underflow, frame exact | no underflow | top-roll0_raw, top-roll10_s08_raw, top-roll10_s13_raw |
| Fetch amplification on the 768 window (tile and header bytes over the footprint), checked per frame | 1.004 (roll 0 and roll 10 at scale 0.8), 1.015 (roll 10 at scale 1.3) | at most 1.15 | top-roll0_raw, top-roll10_s08_raw, top-roll10_s13_raw |
| Smallest prefetch lead after it was first reached, measured from the tile reads to the panel, checked per frame | 3.49 to 7.73 lines (2,680 to 5,935 pixels) | at least 2,048 pixels (2.67 lines) | top-roll0_raw, top-roll10_s08_raw, top-roll10_s13_raw |
| Demand misses that no prefetch covered (MISSES over MISSES + PREFETCH_FILLS) | 1.04 % and 0.03 % at roll 0 (eye 0 and 1), 0 % at roll 10, the same before and after the prefetch retry, because these cases drop no prefetch | reported | top-roll0_raw, top-roll10_s08_raw, top-roll10_s13_raw |
| CPU pose commits at random points, per-slice pose checks | every frame exact, no underflow | exact | top-pose_random, top-pose_sweep |
| Pose step outside the pose-change envelope | underflow as specified, next frame exact | as specified | top-pose_step_outside |
| Pose step inside the pose-change envelope | no underflow, every frame exact, amplification up to 1.610 (eye 1 frame 1, where the step revisits rows already read) | no underflow | top-pose_step_inside |
| Layers at column 0, the last quad column, first and last line, one quad, clipped and shadowed | bit-exact | bit-exact | top-layer_edges, top-layer_bounds, top-layer_shadow |
| Three overlapping narrow layers at the layer budget | bit-exact on eye 1, within the accuracy target on eye 0, no underflow | no underflow | top-layer_overlap |
| Layers at the budget: three layers of 1 to 4 quads on every line, one layer as wide as the budget, read errors on the last read of a piece | bit-exact, no underflow, every visible quad read once in the specified bursts, 16 reads in flight on each layer ID | no underflow | top-layer_narrow, top-layer_wide, top-layer_piece_error |
| Rows of 257 and 258 quads crossing a 4 KB and a piece boundary on every line, 3072-pixel lines (1 and 2 quads above the budget) | bit-exact, no underflow | exact, underflow allowed | top-layer_cross |
| Layer read order: small layers starting on lines 0, 10, 12 and 20 beside a layer of 200 quads, 3072-pixel lines, two frames | bit-exact, each layer's reads in row and burst order, no read granted ahead of a small layer with an earlier line (or the same line and a lower number) | as specified | top-layer_order |
| SLVERR and DECERR on tile data, headers (also with fills pending), mesh rows, layer rows and debug reads | outcomes as specified, frames exact or within the accuracy target with fallback texels, counters equal the memory model (not checked by top-tile_error) | as specified | top-err_tile_data, top-err_header, top-err_hdr_pending, top-err_mesh_rows, top-err_layer_rows, top-tile_error |
| 50 us memory stall, with and without layers | underflow, fallback color, counted, interrupt, next frame bit-exact (accuracy target on the eye with a lens mesh) | next frame exact | top-stall_underflow, top-err_stall_layers |
| Four-frame soak with random errors on every client and a stall | no hang, every frame exact or recovered, error counters equal the memory model | as specified | top-soak_errors |
| Every counter and every debug target read at frame end | equal to the testbench's own counts where observable | exact | top-counters_frame_end |
| DISP_EN cleared in a frame and set again, STATUS around each cut, an eye disabled after its last quad and enabled two frames later | streams idle within 8 clocks, restart at line 0, next frame exact, STATUS follows DISP_EN, the disabled eye streams idle frames | as specified | top-restart_disp_en |
| Reads granted in the clock of a flush (300 DISP_EN restarts that cut frames before their first active clock, arready 100 % and 50 %), DIRECTORY debug reads started across the swap cycle, a header prefetch waiting at the end of a frame, and flushes in the first clock without busy in the read engine's bench | no bound assertion fires, every frame after a run of restarts exact, one answer per debug read, the header request held until taken and the next frames exact | as specified | top-flush_grant, top-dbg_dir_flush, top-hdr_prefetch_end, unit-axi_fill |
| Source of 1000 x 600 pixels (partial header sectors and block rows) reaching every edge in clamp and border mode, DITHER 3 | every frame exact | exact | top-source_partial |
| Every base address above 4 GB (memory answering only at its own bits 39:32) | every frame exact, counters and debug reads as specified | exact | top-address_high |
| IRQ_ENABLE of 0x40, 0x80, 0x00 and 0x17 while tile and header errors arrive, partial W1C clears, a W1C in the latch cycle | the interrupt follows IRQ_STATUS and IRQ_ENABLE, stays low in every clock while the enable is clear, a W1C clears only its bits and leaves SLICE_LATCH set in the latch cycle | as specified | top-irq_enable, top-irq_w1c_latch |
| LATCH_LEAD of 1 and of 259 display clocks | every latch within 8 display clocks of its event; at 259 every frame exact with no underflow, at 1 every frame underflows at its first active clock | as specified | top-latch_lead_min, top-latch_lead_short |
| PREFETCH.LEAD 0 | prefetch counters stay at 0, no tile or header read before the latch of slice 0, frames exact up to the underflow in their first line | as specified | top-prefetch_zero |
| EXOKAY on half of the beats of tile, header, mesh, layer and debug reads | frames, counters, status and debug reads as with OKAY | as specified | top-axi_exokay |
| Layer strides above, equal to and below the row, 32 and 0, at odd positions and sizes | bit-exact on eye 0, within the accuracy target on eye 1, every visible quad read once per row at its own address | bit-exact | top-layer_stride |
| Sampling outside the source at every edge, below -1,024 and past 4,096 pixels, W below 1/16, clamp and border color | every frame exact | exact | top-source_outside |
| Reduced build with two layers and a lens mesh of 4-line cells | frames exact up to their underflow, counters and debug reads as expected | exact up to an underflow | top-layer_mesh_reduced |
| Pose overrun in the register-file bench with the frame controller, held on each table entry, masked and enabled | abort, POSE_OVERRUN status and interrupt, one POSE_OVERRUNS count per overrun; none when the slice ends in the clock before the latch | as specified | unit-regs |
| Core reset alone, display reset alone (also in a frame numbered 0, and with layers and prefetch active) | next frame bit-exact (accuracy target on eye 0 of the resetl cases), first access after each reset as specified | exact | top-reset_core, top-reset_disp, top-reset_disp_number, top-resetl_core, top-resetl_disp |
| Commit and pose commit swept across the swap and latch cycles | outcomes as specified | as specified | unit-regs, top-commit_sweep, top-pose_sweep |
| Prefetcher against the model's footprint, 25 scenarios (roll, scale, perspective, lens mesh, border, LEAD 0 to 8, commits, skips, aborts) | 0 footprint tiles missed | 0 | unit-scan_ahead |
| Prefetcher walk rate | 7.37 pixels per clock at LEAD 8, against a demand rate of 2.81 | at least twice the demand rate | unit-scan_ahead |
| Dropped prefetches offered again, 7 scenarios (10 % of first acceptances dropped, minimum lead, repeated drops, drops pending at frame end, abort and pose commit) | 0 footprint tiles missed apart from tiles that the specification leaves to demand (counted per scenario), every retry equal to the checker's model of the retry buffer | 0 | unit-scan_ahead_drops |
| Layer fetch: rows of every width class from 1 quad to a full line, 4 KB and piece crossings, errors on the last read of a piece, aborts with 16 reads on one ID, budget frames at 150 ns to 1 us | 202,970 quads exact, 0 compositor waits at the budget, at most 16 reads in flight per layer | no wait at the budget | unit-layer_fetch |
| Coordinates against a double-precision computation with one floor | 4,046,352 coordinates, 0 mismatches | exact | unit-coord_gen |
| Coordinate generator rate, checked on a 768 x 768 frame | 1.0000 quads per clock (147,456 quads in 147,456 clocks) | 1 | unit-coord_gen |
| Decoder rate, raw and incompressible base-plus-residual tiles | 8.00 clocks per tile | 8 or better | unit-decomp |
| Cache rate at roll 10 degrees, scale 0.8 | 1.000 quads per clock | 1 | unit-cache_rate |
| Cache rate at 2 texels across, 0.67 down | 0.987 warm, 0.933 cold | 1 | unit-cache_rate (known failing) |
| AXI R beats per clock at 150 ns to 1 us, seeds 1, 2 and 3 | 0.828, 0.830, 0.826 (0.997 to 0.999 at 150 to 310 ns) | 1 | unit-axi_fill; unit-axi_fill_seed2 and unit-axi_fill_seed3 in make regress |
| Tile reads in flight, directed phase behind a full request queue at long latency | 48 at each of seeds 1, 2 and 3 | 48 | unit-axi_fill; unit-axi_fill_seed2 and unit-axi_fill_seed3 in make regress |
| A client presents a mesh or debug ID whose read is outstanding (tile and header IDs by the fill_busy proof) | the request waits for the last beat, other clients are granted (65 to 90 held requests per seed) | as specified | unit-axi_fill |
| Recent-table write-back in the select clock of a prefetch and of a demand lookup of that set, same way and other way | 4 cases pass, each cover point hit; with the forward removed in a copy, 3 of the 4 fail on their outcome and the directory checker fails | as specified | unit-cache (writeback_select) |
| Demand and prefetch of two tiles of one set in consecutive clocks, both orders | 36 clocks of a prefetch held behind a demand allocation, 16 of a demand held behind a prefetch allocation, every quad exact | both orders reached, exact | unit-cache (demand_prefetch_set) |
| Ticket counter back at the ticket of a queued record (65,546 fills through the prefetch port) | the record waits for the fill of the reissued ticket and samples its own tile | as specified | unit-cache_wrap |
| Output FIFO entry whose 2-bit frame number has come round, 256 or more quads queued across four quick display restarts | the frame underflows at its first quad, the next frames stream clean | as specified | unit-out_fifo |
| Reduced build (PA_REDUCED), 256 x 256 window at 64 of 65 clocks, PREFETCH.LEAD 8, roll 8 and -8 at scale 0.8 and 1.3 on raw tiles, roll -7 and 4 on mixed tiles, two frames | every frame bit-exact, no underflow, counters and debug reads as expected | no underflow | top-counters_reduced |
| Reduced window case with every RAM wrapper above 4,096 bits built from its SRAM macros | every frame bit-exact, no underflow, counters and debug reads as expected | no underflow | top-counters_macro (make regress) |
| Nine constrained-random cases (sizes, sources, poses, lens meshes, layers, shadow writes, AXI latency and reordering, errors, toggles, restarts) inside the specified envelope | every frame as the model expects, counters, interrupt status and debug reads as the memory model and the testbench count | as specified | top-random_3; top-random_5 to top-random_25 in make regress |
| Reference model against SciPy map_coordinates (order 1) | 100.0 % identical on 24 random 64 x 64 homographies | within 1 LSB | model-selftest |
| Cache protocol models (pipeline model with 2 queued quads) | no error, 649,118 and 3,724,963 states | no error | make model |
| Line and branch points of rtl/ over make test, and the cover points of the test plan | 100.0 % of lines (1,438 of 1,438), 99.8 % of branches (1,078 of 1,080), 93 of 93 cover points hit | 90 %, 90 %, every point | make coverage |
| Output FIFO never delivers an entry of another frame after it resynchronizes (4 entries, both resets at any time) | proved unbounded for the 2-bit frame number (abc pdr); the wrap of the number by the argument of the specification (section 12), unit-out_fifo and the checker in simulation | proof | make formal |
| Every issued tile read returns exactly once, tickets complete once and in order (ring of 3, tile IDs 0 to 2, any AXI order across IDs) | proved unbounded (abc pdr) | proof | make formal |
| No tile, header, mesh or debug ID is issued while a read on it is outstanding, whatever tags the clients present (every ID pool at full size) | proved unbounded (abc pdr) | proof | make formal |
| Every queued sample served in order within 34 clocks (queue of 2, 2 tickets, fills within 2 clocks, compositor ready every 2nd clock) | order and bound proved unbounded (k-induction, the bound with four service-deadline invariants of the harness) | proof | make formal |
| No layer tag has more than 16 reads in flight (layer fetch with the read engine, full size) | proved unbounded (k-induction); 16 reads on one tag reached by the cover task | proof | make formal |
| Directory never chooses a pinned, held or pending way as victim (one half, 2 sets of 8 ways) | proved unbounded (k-induction with three invariants) | proof | make formal |
| Time of each proof in a clean-clone CI run pinned to 2 cores beside make test | 97 s or less (out_fifo 97 s, fill_busy 85 s, tile_dir_reach 71 s, tile_dir 41 s), against a limit of 420 s | a third of the limit | make formal |
| Time of each proof in a clean-clone CI run on 8 cores beside make test (tree 3cb5dd0) | 96 s wall or less (out_fifo 96 s, layer_reach 87 s, sample_reach 82 s, sample_bound 81 s), against a limit of 420 s | a third of the limit | make formal |
| Full size, three frames, both eyes, all raw, steady head motion, latency 150 ns to 1 us, PREFETCH.LEAD 4, at the poses with the most live tiles per set: roll -8 and -6.5 at scale 0.8, roll -7.5 at scale 1.0, roll -6 at scale 0.9 | no underflow in any frame; amplification per frame 1.164, 1.159, 1.156 at roll -8 (above the target, K-6), 1.133 to 1.134 at roll -6.5, 1.009 at roll -7.5 scale 1.0, 1.037 to 1.043 at roll -6 scale 0.9; smallest lead 5.23 lines | no underflow, at most 1.15 | make release (release_crowded_scale08, release_crowded_scale10) |
| Roll -8 at scale 0.8 with shorter prefetch leads, three full-size frames | no underflow; amplification 1.012 to 1.014 at PREFETCH.LEAD 2, 1.095 to 1.099 at LEAD 3 | reported | make release (release_crowded_lead) |
| Live tiles per 8-way set over roll -10 to +10, scale 0.8 to 1.3, identity mesh | 10 | 8 ways | make occupancy (fails) |
| Full size, three frames, both eyes, all raw, steady head motion, roll 0, +10 and -10 with scale 0.8 (eye 0) and 1.3 (eye 1), PREFETCH.LEAD 4 | no underflow in any frame; amplification per frame 1.004 / 1.005 at roll 0, 1.011 to 1.013 / 1.007 at +10, 1.046 to 1.051 / 1.007 at -10 (eye 0 / eye 1); smallest lead 2.13 lines (6,543 pixels) | no underflow, at most 1.15 | make release (release_roll0, release_roll_plus10, release_roll_minus10) |
| Full-width band of 512 lines at roll -10 and +10, scale 0.8, two frames, tree before the prefetch retry | no underflow; amplification 1.069 (eye 0), 1.015 (eye 1) | at most 1.15 | make release (release_band) |
| Full size, one frame per eye against the model, noise, lens mesh 0.010 with chromatic spread 0.1, roll 7 with perspective and roll -10, per-slice motion | 100.0000 % of channels within 1 LSB, largest error 0 LSB, no underflow, amplification 1.030 / 1.078 | 99.9 % within 1 LSB, never over 2 LSB | make release (release_accuracy) |
| Full size, three frames, lens mesh at the limit (5.75 pixels between red and blue), roll +10 scale 0.8 and roll -10 scale 1.3 | no underflow, amplification 1.046 to 1.052 / 1.147 to 1.150, eye 0 frame 0 100.0000 % within 1 LSB | no underflow | make release (release_lens_limit) |
| Full size, three frames, roll 0 scale 1.0, lens mesh at the limit (eye 0) and at 8 pixels (eye 1) | eye 0 no underflow, amplification 1.027 to 1.044; eye 1 underflows in every frame | no underflow within the limit | make release (release_lens_roll0) |
| Full size, three frames, lens mesh of 15 pixels between red and blue | one underflow per eye in every frame (beyond the limit) | reported | make release (release_lens) |
| Live tiles of the fuller cache half with a lens mesh, roll -10 to +10, scale 0.8 to 1.3, lead 4 | 510 of 512 at 5.75 pixels (roll 0, scale 1.0), 522 at 6.00 | 512 | make occupancy |
| One eye (pa_eye_flat), ASAP7 slow corner, before placement, data pins only, full size | 1,571,458 cells, 184,528 flops, 166 macros, 375,081 um2; setup slack +169.0 ps at 320 MHz and +2,594.7 ps at 232 MHz, hold +47.9 ps and +52.3 ps; 7,586 s, peak 4.1 GB | no negative slack | make synth |
| Shared units (pa_shared_flat: registers and display timing) | 29,456 cells, 5,807 flops, 4,223 um2; setup slack +725.1 ps and +2,905.5 ps, hold +64.8 ps and +52.3 ps | no negative slack | make synth |

## Synthesis

One eye and the shared units were synthesized apart by `make synth` on the
ASAP7 slow corner (tree c28b51d, the split units of the current RTL). The
units of one eye are listed in the following table. The report gives the
worst slack per clock, not per unit. The 20 worst core paths run from the
slice-latch input into the stamp and pin registers of the directory ways with
+169.0 ps, and no path fails. The shared units gave the same figures as
before the split.

| Unit | Cells | Flops | Macros | Area (um2) |
|---|---|---|---|---|
| Directory (pa_tile_dir) | 523,490 | 82,294 | 0 | 71,782 |
| Coordinate generator (pa_coord_gen) | 469,924 | 43,415 | 11 | 67,040 |
| Sampler (pa_sampler) | 127,272 | 5,970 | 0 | 14,344 |
| Scan-ahead generator (pa_scan_ahead) | 88,402 | 12,121 | 4 | 13,364 |
| Lookup (pa_tile_lookup) | 83,761 | 9,609 | 8 | 12,689 |
| Decoder (pa_decomp) | 68,077 | 6,223 | 0 | 8,486 |
| Tile store (pa_tile_store) | 59,968 | 4,957 | 48 | 140,804 |
| Compositor (pa_compositor) | 52,153 | 5,745 | 0 | 7,018 |
| Header cache (pa_hdr_cache) | 26,756 | 3,640 | 4 | 4,618 |
| Layer fetch (pa_layer_fetch) | 19,275 | 3,029 | 27 | 10,213 |
| Mesh fetch (pa_mesh_fetch) | 14,904 | 2,274 | 12 | 5,217 |
| Sample queue (pa_sample_queue) | 11,629 | 1,452 | 32 | 10,446 |
| Fill ring (pa_fill_ring) | 8,717 | 1,483 | 12 | 4,560 |
| Counters (pa_counters) | 6,084 | 932 | 0 | 854 |
| AXI read engine (pa_axi_rd) | 3,972 | 454 | 0 | 472 |
| Output FIFO (pa_out_fifo) | 3,389 | 624 | 8 | 2,730 |
| Debug route (pa_dbg_route) | 2,415 | 258 | 0 | 315 |
| Cache debug (pa_cache_dbg) | 943 | 19 | 0 | 93 |
| Frame controller (pa_frame_ctrl) | 308 | 29 | 0 | 37 |
| One eye in all | 1,571,458 | 184,528 | 166 | 375,081 |
| Registers (pa_regs) | 27,900 | 5,551 | 0 | 3,998 |
| Display timing (pa_disp_timing) | 1,542 | 256 | 0 | 224 |

## Layout

`make pnr` lays out each unit through its wrapper in syn/pnr from one
configuration and the synthesis constraints, at the WC and BC corners,
320 MHz and 232 MHz. The minimum input delays carry 150 ps of the launching
clock tree, so hold repair buffers only paths that are short inside a unit.
Units below 40,000 cells are laid out whole. The larger ones are laid out as
their sub-units, with one instance of each replicated lane, and the parts of
the directory and the tile store at the reduced build. The units are listed
in the following table, largest first, with the cell count after layout or,
where no layout has run, from the flow's synthesis step.

38 of the 62 units have been laid out with the current constraints, and
every one of them passed, with every net routed, no DRC violation and no
negative slack. 35 of them ran on their current RTL. The other three ran on
the RTL before the RAM wrappers were rewritten, which yosys proved equivalent
to the old ones at every parameter set of the design, and their rows say so.
The other 24 units have no clean layout on their current RTL (known issues
K-7). Units below 10,000 cells took 5 to 60 minutes each on this 8-core
machine while other work ran, and pa_persp_div_flat (21,850 cells),
pa_tile_gather_flat (21,259) and pa_decomp_row_flat (15,219) took 37, 39 and
67 minutes.

Every path between the two clocks is held to one core period (3,125 ps) of
datapath delay, without hold checks between the clocks, and the crossing
columns give its worst slack. Only pa_out_fifo_flat, pa_shared_flat and
pa_disp_timing_flat (the display timing of pa_shared_flat on its own) have
both clocks, and they hold every crossing of the design, the FALLBACK_COLOR
capture among them. The single-clock units laid out before
the clock groups were replaced by these bounds have no path that the change
touches, so their rows stand.

| Unit | Size | Cells | Result |
|---|---|---|---|
| pa_shared_flat | whole | 34,047 | 4,796.5 um2, 34,447 nets routed and 0 unrouted, 0 DRC violations; setup +154.4 / +687.3 ps (core); +2,688.7 / +2,875.9 ps (disp), hold +60.7 / +37.7 ps (core); +99.7 / +49.3 ps (disp); crossing +2,899.9 / +3,023.8 ps core to display, +1,656.8 / +1,748.5 ps display to core (WC / BC). Three cores, peak 15.0 GB in detailed route; three earlier attempts ran out of caps of 9, 9 and 13 GB |
| pa_decomp_row_flat | row extract of the decoder | 15,219 | 1,437.1 um2, 17,278 nets routed and 0 unrouted, 0 DRC violations; setup +182.3 / +696.5 ps, hold +335.4 / +253.7 ps (WC / BC). On a 14 % die, after its 40 % die had no room for its 2,540 port bits |
| pa_hdr_cache_flat | whole | 26,222 | 4,674.4 um2, 26,969 nets routed and 0 unrouted, 0 DRC violations; setup +321.9 / +820.1 ps, hold +26.8 / +16.7 ps (WC / BC). Laid out on the RTL before the RAM wrappers were rewritten, which yosys proved equivalent to the old ones at every parameter set of the design |
| pa_persp_div_flat | one divider lane of the coordinate generator | 21,850 | 3,176.1 um2, 21,886 nets routed and 0 unrouted, 0 DRC violations; setup +1,543.1 / +1,932.6 ps, hold +56.6 / +26.2 ps (WC / BC). A first run was ended by the machine running out of memory in detailed route beside other runs |
| pa_tile_store_flat | whole, reduced build | 23,299 | Two attempts failed in clock tree synthesis. In the first, hold repair found 4,206 macro input pins short by up to 519 ps and stopped at its buffer limit. With 600 ps of launching clock latency on its ports, the second found 457 pins short by up to 69 ps and inserted 491 hold buffers, and detailed placement then found no site for one of them beside the macros |
| pa_tile_gather_flat | gather stage of the lookup | 21,259 | 4,123.7 um2, 23,593 nets routed and 0 unrouted, 0 DRC violations; setup +28.0 / +656.3 ps, hold +63.1 / +9.8 ps (WC / BC) |
| pa_layer_fetch_flat | whole | 19,490 | An attempt with a share of 6 GB ran out of memory in detailed route beside other runs. Run as the only large unit beside small ones, it ran out of its 9 GB cap in detailed route (peak 9.2 GB), so it needs a larger cap |
| pa_tile_sched_flat | scheduler of the lookup | 18,714 | Not run |
| pa_tile_window_flat | window stage of the lookup | 18,494 | Two attempts ran out of memory in detailed route, one under a 6 GB share and one at 4.7 GB resident when the machine ran out of memory with a 9 GB cap |
| pa_decomp_bufs_flat | tile buffers of the decoder | 18,389 | Not run |
| pa_scan_box_hom_flat | homography of the probe box | 17,416 | Not run |
| pa_tile_rtt_flat | recent table of the lookup | 16,137 | Not run |
| pa_scan_fifo_flat | probe FIFO of the scan-ahead generator | 15,751 | Not run |
| pa_mesh_fetch_flat | whole | 15,123 | Not run |
| pa_mesh_lane_pixel_flat | one pixel lane of the mesh lane | 13,822 | Not run |
| pa_hom_axis_flat | one axis of the homography | 13,705 | Not run |
| pa_sample_queue_flat | whole | 12,097 | Not run |
| pa_compositor_ctrl_flat | control of the compositor | 12,052 | Not run |
| pa_scan_box_end_flat | one end lane of the probe box | 11,433 | Not run |
| pa_sample_window_flat | one channel window of the sampler | 11,270 | Not run |
| pa_compositor_pixel_flat | one blend lane of the compositor | 11,030 | Not run |
| pa_sample_merge_flat | merge stage of the sampler | 10,532 | Not run |
| pa_scan_half_flat | one half of the request filter | 10,091 | 1,402.2 um2, 10,215 nets routed and 0 unrouted, 0 DRC violations; setup +63.3 / +693.5 ps, hold +87.4 / +48.6 ps (WC / BC) |
| pa_nsplit_flat | one split by N | 7,302 | 954.0 um2, 7,361 nets routed and 0 unrouted, 0 DRC violations; setup +730.3 / +1,519.0 ps, hold +64.3 / +31.8 ps (WC / BC) |
| pa_coord_out_flat | output stage of the coordinate generator | 9,147 | Not run |
| pa_fill_ring_flat | whole | 8,752 | An attempt with a share of 3.2 GB ran out of memory in detailed route. A second run was stopped in detailed route to free the machine, so it has no result |
| pa_mesh_split_flat | one split of the mesh walk | 6,313 | 824.8 um2, 6,374 nets routed and 0 unrouted, 0 DRC violations; setup +711.3 / +1,513.5 ps, hold +61.4 / +29.5 ps (WC / BC) |
| pa_decomp_tile_flat | tile stage of the decoder | 7,648 | Not run |
| pa_mesh_records_flat | records of the mesh walk | 7,227 | Not run |
| pa_hom_w_flat | denominator of the homography | 6,879 | 965.0 um2, 6,969 nets routed and 0 unrouted, 0 DRC violations; setup +1,032.4 / +1,658.3 ps, hold +61.8 / +29.9 ps (WC / BC) |
| pa_decomp_pixel_flat | one pixel unpack of the decoder | 6,294 | Routed, but the constraints then put its output port pixel in the display domain, so no path was timed and the run is no result. The constraints now name the stream ports in full, and with them its input-to-output path misses setup by 508 ps before repair. Not yet run again |
| pa_counters_flat | whole | 7,562 | 1,105.8 um2, 7,640 nets routed and 0 unrouted, 0 DRC violations; setup +1,444.9 / +1,824.6 ps, hold +98.2 / +50.2 ps (WC / BC) |
| pa_tile_record_flat | record stage of the lookup | 7,144 | 1,031.8 um2, 7,933 nets routed and 0 unrouted, 0 DRC violations; setup +1,039.3 / +1,163.8 ps, hold +102.7 / +50.7 ps (WC / BC) |
| pa_scan_filter_flat | filter of the request filter | 5,054 | 642.6 um2, 5,278 nets routed and 0 unrouted, 0 DRC violations; setup +698.1 / +993.3 ps, hold +89.4 / +47.4 ps (WC / BC) |
| pa_coord_delay_flat | delay line of the coordinate generator | 5,867 | 1,618.0 um2, 6,387 nets routed and 0 unrouted, 0 DRC violations; setup +877.0 / +1,056.0 ps, hold +39.9 / +23.5 ps (WC / BC). A first run ran out of its 3 GB share in detailed route |
| pa_scan_box_mesh_flat | mesh bounds of the probe box | 4,727 | Not run |
| pa_tile_dir_way_flat | one way of the directory, reduced build | 4,477 | 623.6 um2, 4,605 nets routed and 0 unrouted, 0 DRC violations; setup +1,541.5 / +1,874.7 ps, hold +104.3 / +51.6 ps (WC / BC) |
| pa_tile_dir_read_flat | read stage of the directory, reduced build | 4,841 | 527.4 um2, 5,410 nets routed and 0 unrouted, 0 DRC violations; setup +72.1 / +726.9 ps, hold +319.0 / +245.5 ps (WC / BC) |
| pa_recip_flat | one reciprocal | 4,392 | 562.8 um2, 4,426 nets routed and 0 unrouted, 0 DRC violations; setup +1,553.7 / +1,907.5 ps, hold +63.4 / +32.4 ps (WC / BC) |
| pa_bilinear_flat | one bilinear filter of the sampler | 4,125 | 515.3 um2, 4,165 nets routed and 0 unrouted, 0 DRC violations; setup +1,155.2 / +1,719.6 ps, hold +94.2 / +69.2 ps (WC / BC) |
| pa_sample_issue_flat | issue stage of the sampler | 5,155 | 694.8 um2, 5,619 nets routed and 0 unrouted, 0 DRC violations; setup +319.4 / +830.2 ps, hold +104.1 / +51.5 ps (WC / BC) |
| pa_axi_rd_flat | whole | 4,797 | 545.2 um2, 5,330 nets routed and 0 unrouted, 0 DRC violations; setup +477.3 / +907.1 ps, hold +104.1 / +51.6 ps (WC / BC). A first run on this RTL ran out of a 4 GB share in detailed route |
| pa_scan_walk_flat | walk of the scan-ahead generator | 3,930 | Stopped at pin placement, because its 2,008 port bits did not fit the edge of a 40 % die. The larger die that it now has has not run |
| pa_tile_match_flat | one match lane of the lookup | 3,936 | 489.4 um2, 4,354 nets routed and 0 unrouted, 0 DRC violations; setup +111.6 / +734.6 ps, hold +324.9 / +248.0 ps (WC / BC) |
| pa_out_fifo_flat | whole | 4,508 | 2,842.6 um2, 5,658 nets routed and 0 unrouted, 0 DRC violations; setup +1,095.2 / +1,178.7 ps (core); +1,579.4 / +1,660.1 ps (disp), hold +91.4 / +42.6 ps (core); +89.2 / +12.6 ps (disp); crossing +2,039.4 / +2,118.7 ps core to display, +2,963.1 / +3,051.6 ps display to core (WC / BC) |
| pa_coord_ctl_flat | control of the coordinate generator | 4,241 | 778.9 um2, 4,867 nets routed and 0 unrouted, 0 DRC violations; setup +1,444.9 / +1,847.1 ps, hold +50.6 / +26.5 ps (WC / BC) |
| pa_tile_dir_write_flat | write stage of the directory, reduced build | 3,650 | 428.5 um2, 4,528 nets routed and 0 unrouted, 0 DRC violations; setup +669.5 / +993.1 ps, hold +94.7 / +43.8 ps (WC / BC). On its 12 % die |
| pa_mesh_blend_flat | one blend of the mesh walk | 2,933 | 348.3 um2, 2,985 nets routed and 0 unrouted, 0 DRC violations; setup +939.6 / +1,618.9 ps, hold +106.3 / +52.3 ps (WC / BC) |
| pa_scan_box_tile_flat | tile box of the probe box | 3,297 | 1,668.8 um2, 3,989 nets routed and 0 unrouted, 0 DRC violations; setup +1,408.5 / +1,697.5 ps, hold +51.3 / +4.2 ps (WC / BC). Laid out on the RTL before the RAM wrappers were rewritten, which yosys proved equivalent to the old ones at every parameter set of the design |
| pa_dbg_route_flat | whole | 2,950 | 357.3 um2, 3,783 nets routed and 0 unrouted, 0 DRC violations; setup +1,063.5 / +1,165.1 ps, hold +145.6 / +70.7 ps (WC / BC) |
| pa_sample_taps_flat | one tap set of the sampler | 2,356 | 236.7 um2, 2,751 nets routed and 0 unrouted, 0 DRC violations; setup +699.6 / +998.4 ps, hold +103.1 / +50.7 ps (WC / BC) |
| pa_tile_dir_ctl_flat | control of the directory | 3,171 | 378.4 um2, 3,735 nets routed and 0 unrouted, 0 DRC violations; setup +941.7 / +1,111.0 ps, hold +104.4 / +51.6 ps (WC / BC) |
| pa_tile_dir_fill_flat | fill-request merge of the directory, reduced build | 2,054 | 289.1 um2, 2,127 nets routed and 0 unrouted, 0 DRC violations; setup +961.1 / +1,121.1 ps, hold +103.5 / +50.5 ps (WC / BC). Laid out on the RTL before the RAM wrappers were rewritten, which yosys proved equivalent to the old ones at every parameter set of the design |
| pa_coord_sum_flat | one sum lane of the coordinate generator | 2,290 | 331.1 um2, 2,557 nets routed and 0 unrouted, 0 DRC violations; setup +1,574.7 / +1,913.6 ps, hold +105.8 / +51.8 ps (WC / BC) |
| pa_mesh_lane_step_flat | step control of the mesh lane | 2,729 | 463.5 um2, 3,085 nets routed and 0 unrouted, 0 DRC violations; setup +662.4 / +956.3 ps, hold +56.1 / +30.4 ps (WC / BC) |
| pa_tile_dir_queue_flat | queue of the directory, reduced build | 1,539 | 219.4 um2, 1,634 nets routed and 0 unrouted, 0 DRC violations; setup +765.5 / +1,028.6 ps, hold +102.4 / +50.7 ps (WC / BC) |
| pa_decomp_ctrl_flat | control of the decoder | 1,059 | 143.1 um2, 1,109 nets routed and 0 unrouted, 0 DRC violations; setup +909.2 / +1,095.6 ps, hold +104.2 / +51.4 ps (WC / BC) |
| pa_cache_dbg_flat | whole | 1,681 | 143.6 um2, 2,215 nets routed and 0 unrouted, 0 DRC violations; setup +1,065.7 / +1,164.9 ps, hold +105.2 / +52.3 ps (WC / BC) |
| pa_mesh_walk_seq_flat | stepping of the mesh walk | 477 | 64.3 um2, 503 nets routed and 0 unrouted, 0 DRC violations; setup +886.5 / +1,081.6 ps, hold +68.5 / +34.7 ps (WC / BC) |
| pa_frame_ctrl_flat | whole | 340 | 39.6 um2, 384 nets routed and 0 unrouted, 0 DRC violations; setup +760.8 / +1,034.3 ps, hold +115.3 / +56.2 ps (WC / BC) |
| pa_disp_timing_flat | display timing of the shared units | 1,917 | 283.8 um2, 1,964 nets routed and 0 unrouted, 0 DRC violations; setup +1,965.3 / +2,081.4 ps (core); +2,720.7 / +2,882.5 ps (disp), hold +97.7 / +48.2 ps (core); +87.0 / +42.7 ps (disp); crossing +2,082.6 / +2,138.3 ps core to display, +1,670.6 / +1,757.1 ps display to core (WC / BC) |
| pa_tile_dir_set_flat | one set of the directory, reduced build | 241 | 30.0 um2, 262 nets routed and 0 unrouted, 0 DRC violations; setup +907.6 / +1,091.9 ps, hold +128.7 / +63.1 ps (WC / BC) |

The parents of the split units hold no logic of their own beyond a few
gates (at most 17 generic gates per parent, from busy and flush signals), as
counted by yosys with every laid-out child as a black box. The directory's
ticket counter, prefetch cap, debug port and event counts are laid out as
pa_tile_dir_ctl.

`make gates` synthesized pa_lsr_top of tree 52ef2c8, whose RTL is this
tree's, at the reduced build (2,223,590 cells, 416,982 um2, 1,859 s, peak
5.3 GB) and both of its tests pass on that netlist. The tests are listed in
the following table.

| Step | Simulator | Result | Time and memory |
|---|---|---|---|
| Window case top-counters_gates (both eyes, one frame of a 256 x 32 window, 6,176 core clocks, latency 150 ns to 1 us with reordering) | Verilator, one library per unit module (clang++-14, -O0), flop model of syn/gates/pa_gates_dff.v checked against the platform's over 3,999 clocks | both eyes bit-exact, no underflow, counter, interrupt and debug checks passed, every AXI read of both eyes equal to the RTL run of the case (242 and 177 reads) | libraries 708 s (session peak 3.2 GB), case 76 s (194 MB) |
| Reset from X, full sequence (both resets, register writes, a pose, CTRL, one frame of a 16 x 32 window of both eyes) | Icarus, every cell a UDP derived from liberty | the 16 control outputs known in every clock after reset (35,435 checks, 0 errors), one frame per eye with its markers, counters and status | build 46 s at 4.3 GB, run 341 s at 1.6 GB |
| Control run of the reset test, both resets withheld | Icarus | 620 errors, control outputs unknown, as required | 46 s |

The window case runs with the project's own model of the flop DFFHQx4, the
only flop of the netlist, because Verilator 5.052 simulates the platform's
model of it wrongly in this netlist (known issues K-28). The two-frame
window case top-counters_reduced has not run on this netlist.

## Repository

The folders are listed in the following table.

| Folder | Contents |
|---|---|
| rtl/ | SystemVerilog RTL, one module per file, with .f file lists |
| dv/ | checkers, unit testbenches, top-level testbench and its random case generator, reference model, Murphi models, test cases, gate-level testbenches |
| doc/ | specification (interface.rst), design review, known issues |
| syn/ | elaboration script, macro stubs, synthesis configuration, constraints and timing script |
| sw/ | C register header |
| scripts/ | test runner, mutant scripts, set-occupancy check, table generator, layout and gate-level runners, cell UDP generator |

## Running

The test command, which CI runs from .ci/run, is

```
make elab &
make formal &
make lint test coverage mutants
```

Elaboration runs beside the other targets because it takes a few minutes on
one core and shares nothing with them. Every Verilator build goes through
ccache when it is installed. `make test` builds the top-level model once as
its own step, and beside it the reduced model (PA_REDUCED) for three window
cases, runs unit tests meanwhile and then starts the longest tests first.
Top-level cases that need no full frame run a 256-line window or one or two
frames, and each says why in its file. `make test` prints the elapsed
and CPU seconds of every test at the end and writes them to
build/test/times.tsv. The test models carry line, branch and cover-point
coverage, so `make coverage` reads the data files of the last `make test`
instead of simulating again. It fails below 90 % of the line or branch points
of rtl/, on a missing or unreadable data file and on a cover point of
doc/test_plan.rst that no test hit. Its exclusions are listed with their
reasons in dv/coverage/exclusions.txt. `make mutants` applies each of the 36
rows of dv/mutants.tsv to a copy of the tree and runs its catching test, and
it takes a test's pass in make test as the baseline when no source is newer.
In the last run below 34 were killed, and m010 and m028 are waived as
equivalent with the reason in their rows. `make formal` runs the SymbiYosys proofs at
reduced sizes beside them, and each property also runs as a concurrent
assertion in a bound checker in make test.

`make regress` runs dv/regress.list outside CI, with the runner, the pass
rules and the known failing list of `make test`. It holds eight of the nine
random cases, the second and third seeds of unit-axi_fill, and the reduced
model with its RAMs built from SRAM macros together with its window case
(top-counters_macro). Each repeats a check that make test makes with
top-random_3, unit-axi_fill, top-counters_reduced or unit-ram_map, as section
4.7 of the test plan lists. Its top-level cases run on the model of make test
in build/top with coverage on, so after a make test it builds nothing new, and
its results and times go to build/regress. These tests were moved out of make
test to keep CI on 2 cores near an hour. Pinned to 2 cores of the 8-core
machine beside layouts, syntheses and other builds, make test of all 85 tests
from an empty build folder took 3,642 s wall and 5,478 CPU seconds (tree
1f84b36), of which the tests now in make regress took 578 CPU seconds, and
make mutants then took 925 s wall and 1,661 CPU seconds. make regress took
126 s wall and 232 CPU seconds after it, and all 13 entries passed. In that
make test model-selftest failed because SciPy was missing on the machine, and
it passed once SciPy was installed.

The CI times are listed in the following table.

| Run | Time | Tree |
|---|---|---|
| .ci/run from a clean clone pinned to 2 cores, all six checks, with a synthesis, a layout and at its end a second CI run on the same machine | 4,407 s (make test 3,370 s wall and 6,062 CPU seconds, 60 passed and 1 known failing; make coverage and make formal passed, no proof above 97 s; make mutants 954 s) | 303bf04 |
| .ci/run from a clean clone on 8 cores with a second make test beside it | 2,498 s (make test 2,087 s wall, 60 passed and 1 known failing, beside a second make test of 2,078 s; make coverage and make formal passed, no proof above 117 s; make mutants 376 s) | 445f979 |
| .ci/run from a clean clone on 8 cores beside layouts, a gate-level simulation and other builds | make test 2,431 s wall (73 tests, 72 passed and 1 known failing); make elab and make formal passed, longest proof 307 s wall and 62 s of process time; make coverage failed on two proof reach points that the test plan listed with the simulation cover points, and passed on the same data once they were listed apart; make mutants, run apart on the same tree, killed 34 and waived 2 in 905 s | 06b440c |
| .ci/run from a clean clone pinned to 2 cores, beside layouts and gate-level runs on the other 6 cores | 2,533 s (make test 2,030 s wall and 3,790 CPU seconds, 74 tests, 73 passed and 1 known failing; make elab, make formal and make coverage passed, longest proof 42 s; make mutants killed 33 and waived 2 in 460 s) | e6ec49e |
| .ci/run from a clean clone on 8 cores, after the layouts and gate-level runs had ended | 1,087 s (make test 765 s wall and 4,711 CPU seconds, 75 tests, 74 passed and 1 known failing; make elab, make formal and make coverage passed, longest proof 40 s, 100.0 % of lines and 99.8 % of branches; make mutants killed 33 and waived 2 in 298 s) | 27d22a7 |
| .ci/run from a clean clone on 8 cores, with only a stopped layout beside it | 2,160 s (make test 1,626 s wall and 10,580 CPU seconds, 85 tests, 84 passed and 1 known failing; make elab, make formal and make coverage passed, longest proof 96 s; make mutants killed 34 and waived 2 in 481 s) | 3cb5dd0 |
| .ci/run from a clean clone on 8 cores, with no other build running | 913 s (make test 678 s wall and 4,783 CPU seconds, 78 tests, 77 passed and 1 known failing; make elab, make formal and make coverage passed, longest proof 27 s, 100.0 % of lines and 99.8 % of branches; make mutants killed 34 and waived 2 in 213 s) | 0762e0a |

`make model` runs the Murphi models of the tile cache protocol,
`make occupancy` the set-occupancy check, `make content` regenerates the
ffmpeg test content, `make release` runs the full-size cases
(dv/tests/cases/release_*.case) side by side and prints one line of figures
per run, `make synth` synthesizes one eye and the shared units
separately on ASAP7 (OpenROAD flow, slang front end, -noabc, the platform's
RAM macros) and times them at the slow corner, and `make pnr` lays out the
units of syn/pnr at the slow and fast corners and checks the flow's reports.
Units below 40,000 cells are laid out whole and the larger units as their
sub-units (the directory parts and the tile store at the reduced build), with
units past 20,000 cells one at a time within a memory cap of 20 GB.
`make gates` synthesizes pa_lsr_top at the reduced build with the settings of
make synth, runs top-counters_gates on the netlist in Verilator with the
platform's cell models and its own flop model, built as one library per unit
module because a flat build of the netlist does not fit in memory, and runs
the reset test from X in Icarus. These run outside CI. The
Python scripts run on /usr/bin/python3 with Debian's NumPy and SciPy, which
.ci/run installs.
