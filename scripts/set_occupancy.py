#!/usr/bin/env python3
# =============================================================================
# set_occupancy.py
# Live tiles per directory set over the warp envelope
# =============================================================================

import sys

import numpy as np

# -----------------------------------------------------------------------------
# Geometry
# -----------------------------------------------------------------------------

WIDTH = 3072
HEIGHT = 3072
TILE = 8
TILE_COLUMNS = WIDTH // TILE
HALF_SLOTS = 512
WAYS = 8
SETS = HALF_SLOTS // WAYS

LEAD_LINES = 4
QUEUE_PIXELS = 2048
LOOKUP_PIXELS = 32
LENS_CORNER_PX = 40.0
CHROMA_SPREAD = 0.005

ROLLS = np.arange(0.0, 10.01, 0.5)
SCALES = np.round(np.arange(0.8, 1.301, 0.1), 2)

# Sampler positions are taken every SEGMENT pixels on 8 consecutive lines at
# five places from top to bottom, and a band's tiles are the union of its
# segments. Every pixel of those lines is evaluated, in clamp mode, and the
# lookup window is taken on every third line.
SEGMENT = 512
START_LINES = 8
PLACES = (0, 760, 1532, 2300, HEIGHT - START_LINES - LEAD_LINES - 2)
BAND_SEGMENTS = (LEAD_LINES * WIDTH + QUEUE_PIXELS) // SEGMENT

CENTER = np.array([(WIDTH - 1) / 2.0, (HEIGHT - 1) / 2.0])
CORNER_RADIUS = float(np.hypot(*CENTER))

INDICES = {
    "a": ("column mod S", lambda column, row: column % SETS),
    "b": ("(column >> 1) mod S", lambda column, row: (column >> 1) % SETS),
    "c": ("((column >> 1) + row) mod S", lambda column, row: ((column >> 1) + row) % SETS),
}


# -----------------------------------------------------------------------------
# Tiles touched by one output line
# -----------------------------------------------------------------------------

def line_tiles(y, roll, scale):
    x = np.arange(WIDTH, dtype=np.float64)
    dx = x - CENTER[0]
    dy = np.full_like(x, y - CENTER[1])

    cos_r = np.cos(np.radians(roll)) / scale
    sin_r = np.sin(np.radians(roll)) / scale
    u = CENTER[0] + cos_r * dx - sin_r * dy
    v = CENTER[1] + sin_r * dx + cos_r * dy

    # Barrel mesh in output space
    radius = np.hypot(dx, dy) / CORNER_RADIUS
    gain = LENS_CORNER_PX / CORNER_RADIUS * radius * radius
    u += dx * gain
    v += dy * gain

    ids = []
    for spread in (1.0 + CHROMA_SPREAD, 1.0, 1.0 - CHROMA_SPREAD):
        cu = CENTER[0] + spread * (u - CENTER[0])
        cv = CENTER[1] + spread * (v - CENTER[1])
        tu = np.floor(cu).astype(np.int64)
        tv = np.floor(cv).astype(np.int64)
        for ou in (0, 1):
            for ov in (0, 1):
                tx = np.clip(tu + ou, 0, WIDTH - 1) // TILE
                ty = np.clip(tv + ov, 0, HEIGHT - 1) // TILE
                ids.append(ty * TILE_COLUMNS + tx)
    return np.stack(ids)


def per_set(live, index):
    column = live % TILE_COLUMNS
    row = live // TILE_COLUMNS
    slot_set = INDICES[index][1](column, row)
    return np.bincount((column & 1) * SETS + slot_set, minlength=2 * SETS)


# -----------------------------------------------------------------------------
# Lookup window
# -----------------------------------------------------------------------------

# Distinct tiles of one set under every run of LOOKUP_PIXELS, at half-run steps.
def window_worst(ids):
    step = LOOKUP_PIXELS // 2
    runs = WIDTH // step - 1
    starts = np.arange(runs) * step
    cols = starts[:, None] + np.arange(LOOKUP_PIXELS)[None, :]
    tiles = np.sort(ids[:, cols].transpose(1, 0, 2).reshape(runs, -1), axis=1)
    first = np.ones_like(tiles, dtype=bool)
    first[:, 1:] = tiles[:, 1:] != tiles[:, :-1]
    column = tiles % TILE_COLUMNS
    key = np.arange(runs)[:, None] * 2 * SETS + (column & 1) * SETS + (column >> 1) % SETS
    return int(np.bincount(key[first], minlength=runs * 2 * SETS).max())


# -----------------------------------------------------------------------------
# Worst case over every band of one pose
# -----------------------------------------------------------------------------

def worst_sets(roll, scale):
    worst = {index: 0 for index in INDICES}
    worst["live"] = 0
    worst["window"] = 0
    for top in PLACES:
        segments = []
        for y in range(top, top + START_LINES + LEAD_LINES + 1):
            ids = line_tiles(y, roll, scale)
            if (y - top) % 3 == 0:
                worst["window"] = max(worst["window"], window_worst(ids))
            for part in ids.reshape(12, WIDTH // SEGMENT, SEGMENT).transpose(1, 0, 2):
                segments.append(np.unique(part))

        for first in range(START_LINES * WIDTH // SEGMENT):
            live = np.unique(np.concatenate(segments[first:first + BAND_SEGMENTS]))
            half = (live % TILE_COLUMNS) & 1
            worst["live"] = max(worst["live"], int(np.bincount(half, minlength=2).max()))
            for index in INDICES:
                worst[index] = max(worst[index], int(per_set(live, index).max()))
    return worst


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

def main():
    table = {}
    for roll in ROLLS:
        for scale in SCALES:
            table[(roll, scale)] = worst_sets(roll, scale)

    print(f"Live tiles per set, {WAYS} ways, {SETS} sets per half, "
          f"lead {LEAD_LINES} lines + {QUEUE_PIXELS} px")
    print("cell = index (a) / (b) / (c)")
    print()
    print("roll " + "".join(f"{s:>12.2f}" for s in SCALES))
    for roll in ROLLS:
        cells = "".join("{:>6d}/{:>2d}/{:>2d}".format(*(table[(roll, s)][i] for i in "abc"))
                        for s in SCALES)
        print(f"{roll:>4.1f} {cells}")
    print()

    def peak(key):
        return max(cell[key] for cell in table.values())

    print(f"live tiles per half         max {peak('live'):>3d} of {HALF_SLOTS} slots")
    print(f"lookup window {LOOKUP_PIXELS} px, index (b) max {peak('window'):>3d} tiles of one set")
    for index, (name, _) in INDICES.items():
        verdict = "fits" if peak(index) <= WAYS else "exceeds"
        print(f"index ({index}) {name:<28s} max {peak(index):>3d} live tiles per set, "
              f"{verdict} {WAYS} ways")
    return 1 if peak("b") > WAYS else 0


if __name__ == "__main__":
    sys.exit(main())
