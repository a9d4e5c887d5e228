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
                    APB4                                  clk_core | clk_disp
                     |                                             |
                 pa_regs ---- pose table, shadow sets     pa_disp_timing
                     |                                             |
   per eye (pa_eye)  v                                             v
   AXI4 <-> pa_axi_rd <-> pa_fill_ring -> pa_decomp ---+      pa_out_fifo --> pixel stream
              ^   ^                                    | fill     ^
              |   +-- pa_hdr_cache                     v          |
              |                                   pa_tile_store   |
   pa_mesh_fetch                                       |          |
        |                                              v          |
   pa_coord_gen -> pa_tile_lookup -> pa_sample_queue -> pa_sampler -> pa_compositor
                        |                                 
                   pa_tile_dir (tickets, pins)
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
  with pins, held bits, merge and replay, and a banked store that serves the
  12 channel footprints of a quad in one clock.
- Exact coordinates: homography plus per-channel lens mesh, floored once to
  1/64 pixel through a pipelined reciprocal with remainder correction.
- Bilinear filtering with clamp or border color, 4 x 4 ordered dither to 10,
  8 or 6 bits, dual-clock output FIFOs with underflow substitution and
  resynchronization by frame number.

The scan-ahead prefetcher and the layer fetch are not built, and doc/known_issues.rst
lists them with every other open item.

## Measured results

The following results were measured on 768 x 768 windows and on unit
testbenches. The target column holds the specification's figure.

| Measurement | Result | Target | Measured by |
|---|---|---|---|
| Identity pose, constant, base-plus-residual and raw tiles, both eyes | bit-exact | bit-exact | top-identity_modes |
| Roll up to 10 degrees, scale 0.8 and 1.3, perspective, lens mesh with chromatic spread, noise and testsrc2 content | 100.0 % of channels within 1 LSB, largest error 0 LSB | 99.9 % within 1 LSB, never over 2 LSB | top-warp_roll |
| 50 us memory stall | underflow from line 207, fallback color, counted, interrupt, next frame bit-exact | next frame exact | top-stall_underflow |
| Core reset alone, display reset alone (also in a frame numbered 0) | next frame bit-exact, first access after each reset as specified | exact | top-reset_core, top-reset_disp, top-reset_disp_number |
| SLVERR on tile data and headers for one frame | error tiles as fallback, other frames bit-exact | as specified | top-tile_error |
| Commit and pose commit swept across the swap and latch cycles | outcomes as specified | as specified | unit-regs, top-commit_sweep, top-pose_sweep |
| Coordinates against a double-precision computation with one floor | 3,708,792 coordinates, 0 mismatches | exact | unit-coord_gen |
| Coordinate generator rate | 1.0000 quads per clock | 1 | unit-coord_gen |
| Decoder rate, raw and incompressible base-plus-residual tiles | 8.00 clocks per tile | 8 or better | unit-decomp |
| Cache rate at roll 10 degrees, scale 0.8 | 1.000 quads per clock | 1 | unit-cache_rate |
| Cache rate at 2 texels across, 0.67 down | 0.987 warm, 0.955 cold | 1 | unit-cache_rate (known failing) |
| AXI R beats per clock, 48 tile reads in flight | 1.000 at 150 to 310 ns, 0.860 at 150 ns to 1 us | 1 | unit-axi_fill |
| Reference model against SciPy map_coordinates (order 1) | 100.0 % identical on 24 random 64 x 64 homographies | within 1 LSB | model-selftest |
| Cache protocol models | no error, 649,118 and 4,247,263 states | no error | make model |
| Live tiles per set over the roll and scale envelope | 22 | 8 ways | make occupancy (fails) |

The top-level cases run the display at 400 clocks per line (192 active) and
the memory at 40 to 160 ns of latency, because the demand path alone cannot
fetch the first tile row of a raw frame inside the 2-line pose lead. The
zero-underflow, fetch-amplification and full-size accuracy targets need the
scan-ahead prefetcher and were not measured.

## Repository

| Folder | Contents |
|---|---|
| rtl/ | SystemVerilog RTL, one module per file, with .f file lists |
| dv/ | checkers, unit testbenches, top-level testbench, reference model, Murphi models, test cases |
| doc/ | specification (interface.rst), design review, known issues |
| syn/ | elaboration script and macro stubs |
| sw/ | C register header |
| scripts/ | test runner, mutant scripts, set-occupancy check, table generator |

## Running

The test command, which CI runs from .ci/run, is

```
make lint elab test mutants
```

On 8 cores the whole command takes about 21 minutes from a clean clone, of
which the 11 top-level cases take about 7 (each 2 or 3 frames of a 768 x 768
window on both eyes). This is above the ten minutes that CI aims at.

`make model` runs the Murphi models of the tile cache protocol,
`make occupancy` the set-occupancy check and `make content` regenerates the
ffmpeg test content. These run outside CI. The Python scripts run on
/usr/bin/python3 with Debian's NumPy and SciPy, which .ci/run installs.
