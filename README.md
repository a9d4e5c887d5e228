# Paita-LSR

Paita-LSR is a dual-eye late-stage reprojection engine for a mixed-reality
headset SoC. For each eye it reads a compressed RGB10 eye buffer as 8 x 8 tiles
over a 256-bit AXI4 read manager, maps every output pixel through a per-slice
homography and a per-channel lens mesh, filters the source bilinearly,
composites head-locked layers, dithers to the panel depth and streams four
pixels per display clock to the panel. The core clock is 320 MHz and the
display clock 232 MHz. The target library is ASAP7 with SRAM macros.

The port, register and data-format specification is doc/interface.rst. The
review findings and the tests that cover them are in doc/design_review.rst.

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
- Performance and error counters that count every event in its own clock,
  and a debug window onto memory, the tile store, the directory and the
  header cache.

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
| Fetch amplification on the 768 window (tile and header bytes over the footprint) | 1.004 (roll 0 and roll 10 at scale 0.8), 1.015 (roll 10 at scale 1.3) | at most 1.15 | top-roll0_raw, top-roll10_s08_raw, top-roll10_s13_raw |
| Smallest prefetch lead after it was first reached, measured at the panel | 3.49 to 7.73 lines | at least 2,048 pixels (2.67 lines) | top-roll0_raw, top-roll10_s08_raw, top-roll10_s13_raw |
| Demand misses that no prefetch covered (MISSES over MISSES + PREFETCH_FILLS) | 1.04 % and 0.03 % at roll 0 (eye 0 and 1), 0 % at roll 10, the same before and after the prefetch retry, because these cases drop no prefetch | reported | top-roll0_raw, top-roll10_s08_raw, top-roll10_s13_raw |
| CPU pose commits at random points, per-slice pose checks | every frame exact, no underflow | exact | top-pose_random, top-pose_sweep |
| Pose step outside the pose-change envelope | underflow as specified, next frame exact | as specified | top-pose_step_outside |
| Pose step inside the pose-change envelope | no underflow, every frame exact, amplification up to 1.610 (eye 1 frame 1, where the step revisits rows already read) | no underflow | top-pose_step_inside |
| Layers at column 0, the last quad column, first and last line, one quad, clipped and shadowed | bit-exact | bit-exact | top-layer_edges, top-layer_bounds, top-layer_shadow |
| Three overlapping narrow layers at the layer budget | bit-exact, no underflow | no underflow | top-layer_overlap |
| Layers at the budget: three layers of 1 to 4 quads on every line, one layer as wide as the budget, read errors on the last read of a piece | bit-exact, no underflow, every visible quad read once in the specified bursts, 16 reads in flight on each layer ID | no underflow | top-layer_narrow, top-layer_wide, top-layer_piece_error |
| Rows of 257 and 258 quads crossing a 4 KB and a piece boundary on every line, 3072-pixel lines (1 and 2 quads above the budget) | bit-exact, no underflow | exact, underflow allowed | top-layer_cross |
| SLVERR and DECERR on tile data, headers (also with fills pending), mesh rows, layer rows and debug reads | outcomes as specified, counters equal the memory model, next frame exact | as specified | top-err_tile_data, top-err_header, top-err_hdr_pending, top-err_mesh_rows, top-err_layer_rows, top-tile_error |
| 50 us memory stall, with and without layers | underflow, fallback color, counted, interrupt, next frame bit-exact | next frame exact | top-stall_underflow, top-err_stall_layers |
| Four-frame soak with random errors on every client and a stall | no hang, every frame exact or recovered, error counters equal the memory model | as specified | top-soak_errors |
| Every counter and every debug target read at frame end | equal to the testbench's own counts where observable | exact | top-counters_frame_end |
| Core reset alone, display reset alone (also in a frame numbered 0, and with layers and prefetch active) | next frame bit-exact, first access after each reset as specified | exact | top-reset_core, top-reset_disp, top-reset_disp_number, top-resetl_core, top-resetl_disp |
| Commit and pose commit swept across the swap and latch cycles | outcomes as specified | as specified | unit-regs, top-commit_sweep, top-pose_sweep |
| Prefetcher against the model's footprint, 25 scenarios (roll, scale, perspective, lens mesh, border, LEAD 0 to 8, commits, skips, aborts) | 0 footprint tiles missed | 0 | unit-scan_ahead |
| Prefetcher walk rate | 7.37 pixels per clock at LEAD 8, against a demand rate of 2.81 | at least twice the demand rate | unit-scan_ahead |
| Dropped prefetches offered again, 7 scenarios (10 % of first acceptances dropped, minimum lead, repeated drops, drops pending at frame end, abort and pose commit) | 0 footprint tiles missed apart from tiles that the specification leaves to demand (counted per scenario), every retry equal to the checker's model of the retry buffer | 0 | unit-scan_ahead_drops |
| Layer fetch: rows of every width class from 1 quad to a full line, 4 KB and piece crossings, errors on the last read of a piece, aborts with 16 reads on one ID, budget frames at 150 ns to 1 us | 202,970 quads exact, 0 compositor waits at the budget, at most 16 reads in flight per layer | no wait at the budget | unit-layer_fetch |
| Coordinates against a double-precision computation with one floor | 3,653,112 coordinates, 0 mismatches | exact | unit-coord_gen |
| Coordinate generator rate | 1.0000 quads per clock | 1 | unit-coord_gen |
| Decoder rate, raw and incompressible base-plus-residual tiles | 8.00 clocks per tile | 8 or better | unit-decomp |
| Cache rate at roll 10 degrees, scale 0.8 | 1.000 quads per clock | 1 | unit-cache_rate |
| Cache rate at 2 texels across, 0.67 down | 0.987 warm, 0.933 cold | 1 | unit-cache_rate (known failing) |
| AXI R beats per clock, 48 tile reads in flight | 0.827 at 150 ns to 1 us | 1 | unit-axi_fill |
| Reference model against SciPy map_coordinates (order 1) | 100.0 % identical on 24 random 64 x 64 homographies | within 1 LSB | model-selftest |
| Cache protocol models (pipeline model with 2 queued quads) | no error, 649,118 and 3,724,963 states | no error | make model |
| Line and branch points of rtl/ over make test, and the cover points of the test plan | 100.0 % of lines (1,420 of 1,420), 99.7 % of branches (1,063 of 1,066), 86 of 86 cover points hit | 90 %, 90 %, every point | make coverage |
| Output FIFO never delivers an entry of another frame after it resynchronizes (4 entries, both resets at any time) | proved unbounded (abc pdr) | proof | make formal |
| Every issued tile read returns exactly once, tickets complete once and in order (ring of 3, tile IDs 0 to 2, any AXI order across IDs) | proved unbounded (abc pdr) | proof | make formal |
| Every queued sample served in order within 36 clocks (queue of 2, fills within 3 clocks, compositor ready every 2nd clock) | order proved to depth 20, bound to depth 48 (bounded) | proof | make formal |
| Directory never chooses a pinned, held or pending way as victim (one half, 2 sets of 8 ways) | proved to depth 30 (bounded) | proof | make formal |
| Live tiles per 8-way set over roll -10 to +10, scale 0.8 to 1.3, identity mesh | 10 | 8 ways | make occupancy (fails) |
| Full size, three frames, both eyes, all raw, steady head motion, roll 0, +10 and -10 with scale 0.8 (eye 0) and 1.3 (eye 1), PREFETCH.LEAD 4 | no underflow in any frame; amplification per frame 1.004 / 1.005 at roll 0, 1.011 to 1.013 / 1.007 at +10, 1.046 to 1.051 / 1.007 at -10 (eye 0 / eye 1); smallest lead 2.13 lines (6,543 pixels) | no underflow, at most 1.15 | make release (release_roll0, release_roll_plus10, release_roll_minus10) |
| Full-width band of 512 lines at roll -10 and +10, scale 0.8, two frames, tree before the prefetch retry | no underflow; amplification 1.069 (eye 0), 1.015 (eye 1) | at most 1.15 | make release (release_band) |
| Full size, one frame per eye against the model, noise, lens mesh 0.010 with chromatic spread 0.1, roll 7 with perspective and roll -10, per-slice motion | 100.0000 % of channels within 1 LSB, largest error 0 LSB, no underflow, amplification 1.030 / 1.078 | 99.9 % within 1 LSB, never over 2 LSB | make release (release_accuracy) |
| Full size, three frames, lens mesh at the limit (5.75 pixels between red and blue), roll +10 scale 0.8 and roll -10 scale 1.3 | no underflow, amplification 1.046 to 1.052 / 1.147 to 1.150, eye 0 frame 0 100.0000 % within 1 LSB | no underflow | make release (release_lens_limit) |
| Full size, three frames, roll 0 scale 1.0, lens mesh at the limit (eye 0) and at 8 pixels (eye 1) | eye 0 no underflow, amplification 1.027 to 1.044; eye 1 underflows in every frame | no underflow within the limit | make release (release_lens_roll0) |
| Full size, three frames, lens mesh of 15 pixels between red and blue | one underflow per eye in every frame (beyond the limit) | reported | make release (release_lens) |
| Live tiles of the fuller cache half with a lens mesh, roll -10 to +10, scale 0.8 to 1.3, lead 4 | 510 of 512 at 5.75 pixels (roll 0, scale 1.0), 522 at 6.00 | 512 | make occupancy |
| One eye (pa_eye_flat), ASAP7 slow corner, before placement, data pins only, tree before the directory split, prefetch retry and layer reads per ID | 1,578,962 cells, 181,864 flops, 175 macros, 377,573 um2; setup slack +242.8 ps at 320 MHz and +2,605.0 ps at 232 MHz, hold +47.9 ps; largest units directory 523,020 cells, coordinate generator 470,042 | no negative slack | make synth |
| Shared units (pa_shared_flat: registers and display timing) | 29,451 cells, 5,807 flops, 4,223 um2; setup slack +716.6 ps and +2,905.5 ps | no negative slack | make synth |
| Layout of pa_frame_ctrl, whole, ASAP7, WC and BC | 340 cells, 39.6 um2, 384 nets routed, 0 unrouted, 0 DRC violations; core setup +760.8 ps (WC) and +1,034.3 ps (BC), hold +49.0 ps and +56.0 ps | routed, no violation, no negative slack | make pnr |
| Layout of pa_counters, whole (32 counters), ASAP7, WC and BC | 8,032 cells, 1,140.1 um2, 8,110 nets routed, 0 unrouted, 0 DRC violations; core setup +1,428.9 ps (WC) and +1,820.9 ps (BC), hold +30.7 ps and +32.5 ps | routed, no violation, no negative slack | make pnr |
| Layout of pa_shared_flat and pa_hdr_cache, whole, two attempts each | global route clean on the second attempt, detailed route stopped by the 9 GB memory cap; slack after global route +70.1 ps and +308.4 ps setup (WC), +10.4 ps and +10.3 ps hold (BC) | routed, no violation, no negative slack | make pnr (missed) |

## Repository

The folders are listed in the following table.

| Folder | Contents |
|---|---|
| rtl/ | SystemVerilog RTL, one module per file, with .f file lists |
| dv/ | checkers, unit testbenches, top-level testbench, reference model, Murphi models, test cases |
| doc/ | specification (interface.rst), design review, known issues |
| syn/ | elaboration script, macro stubs, synthesis configuration, constraints and timing script |
| sw/ | C register header |
| scripts/ | test runner, mutant scripts, set-occupancy check, table generator |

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
its own step, runs unit tests meanwhile and then starts the longest tests
first. Top-level cases that need no full frame run a 256-line window or one
or two frames, and each says why in its file. `make test` prints the elapsed
and CPU seconds of every test at the end and writes them to
build/test/times.tsv. The test models carry line, branch and cover-point
coverage, so `make coverage` reads the data files of the last `make test`
instead of simulating again. It fails below 90 % of the line or branch points
of rtl/, on a missing or unreadable data file and on a cover point of
doc/test_plan.rst that no test hit. Its exclusions are listed with their
reasons in dv/coverage/exclusions.txt. `make mutants` applies each of the 36
rows of dv/mutants.tsv to a copy of the tree and runs its catching test, and
it takes a test's pass in make test as the baseline when no source is newer.
In the runs below 34 were killed, and m010 and m028 are waived as equivalent
with the reason in their rows. `make formal` runs the SymbiYosys proofs at
reduced sizes beside them, and each property also runs as a concurrent
assertion in a bound checker in make test.

The CI times are listed in the following table.

| Run | Time | Tree |
|---|---|---|
| .ci/run from a clean clone on 8 cores, all six checks | 1,059 s (make test 787 s wall and 4,386 CPU seconds, 56 passed and 1 known failing; make coverage and make formal passed; make mutants 258 s) | the tree of this README's tests |
| .ci/run of lint, test, mutants and elab, pinned to 2 cores of a loaded machine | 2,994 s (make test 2,453 s wall and 3,814 CPU seconds, 56 passed and 1 known failing; make mutants 520 s) | the tree before make coverage joined the test command, with the same tests and models |

`make model` runs the Murphi models of the tile cache protocol,
`make occupancy` the set-occupancy check, `make content` regenerates the
ffmpeg test content, `make release` runs the full-size cases
(dv/tests/cases/release_*.case) side by side and prints one line of figures
per run, `make synth` synthesizes one eye and the shared units
separately on ASAP7 (OpenROAD flow, slang front end, -noabc, the platform's
RAM macros) and times them at the slow corner, and `make pnr` lays out the
units of syn/pnr at the slow and fast corners and checks the flow's reports.
These run outside CI. The
Python scripts run on /usr/bin/python3 with Debian's NumPy and SciPy, which
.ci/run installs.
