#!/usr/bin/env python3
# =============================================================================
# set_occupancy.py
# Live tiles per set and half over the warp envelope
# =============================================================================

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))),
                                "dv", "model"))

import pa_case
import pa_ref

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
LOOKUP_BOUND = WAYS

ROLLS = np.round(np.arange(-10.0, 10.01, 0.5), 2)
SCALES = np.round(np.arange(0.8, 1.301, 0.1), 2)

# Identity mesh is the target condition. The lens mesh is a barrel of 40
# pixels at the corner, with red and blue scaled by +0.5 % and -0.5 % about
# the center.
MESHES = {
    "identity": (0.0, (1.0,)),
    "lens": (40.0, (1.005, 1.0, 0.995)),
}

# Sampler positions are taken every SEGMENT pixels on 8 consecutive lines at
# five places from top to bottom, and a band's tiles are the union of its
# segments. Every pixel of those lines is evaluated, in clamp mode, and the
# lookup window is taken on every third line.
SEGMENT = 512
START_LINES = 8
PLACES = (0, 760, 1532, 2300, HEIGHT - START_LINES - LEAD_LINES - 2)
BAND_SEGMENTS = (LEAD_LINES * WIDTH + QUEUE_PIXELS) // SEGMENT
LINE_SEGMENTS = WIDTH // SEGMENT
STARTS = START_LINES * LINE_SEGMENTS

CENTER = np.array([(WIDTH - 1) / 2.0, (HEIGHT - 1) / 2.0])
CORNER_RADIUS = float(np.hypot(*CENTER))

# Set index within a half, as functions of the column pair (column >> 1)
# and the row. SELECTED is the one of pa_tile_dir.
INDICES = {
    "a": ("pair mod S", lambda pair, row: pair % SETS),
    "b": ("(pair + row) mod S", lambda pair, row: (pair + row) % SETS),
    "c": ("(pair - row) mod S", lambda pair, row: (pair - row) % SETS),
    "d": ("(pair + 2 row) mod S", lambda pair, row: (pair + 2 * row) % SETS),
    "e": ("(pair + (row >> 1)) mod S", lambda pair, row: (pair + (row >> 1)) % SETS),
    "f": ("(3 pair + row) mod S", lambda pair, row: (3 * pair + row) % SETS),
    "g": ("(pair + 3 row) mod S", lambda pair, row: (pair + 3 * row) % SETS),
}
SELECTED = "b"

# Lens sweep with the mesh that the case builder writes for "lens A S". Red
# and blue part vertically by A S HEIGHT source pixels at the top and bottom
# of the center column, and by twice that at the corners. A is the barrel of
# 40 pixels at the corners.
LENS_STRENGTH = 0.013
LENS_SEPARATIONS = (0.0, 2.0, 4.0, 5.0, 6.0, 8.0, 10.0, 15.0)
LENS_STEP = 0.25
LENS_ROLLS = np.round(np.arange(-10.0, 10.01, 2.5), 2)
LENS_CHUNK = 32
SEGMENTS = HEIGHT * LINE_SEGMENTS


# -----------------------------------------------------------------------------
# Tiles touched by one output line
# -----------------------------------------------------------------------------

def line_tiles(y, roll, scale, mesh):
    corner_px, spreads = MESHES[mesh]
    x = np.arange(WIDTH, dtype=np.float64)
    dx = x - CENTER[0]
    dy = np.full_like(x, y - CENTER[1])

    cos_r = np.cos(np.radians(roll)) / scale
    sin_r = np.sin(np.radians(roll)) / scale
    u = CENTER[0] + cos_r * dx - sin_r * dy
    v = CENTER[1] + sin_r * dx + cos_r * dy

    # Barrel mesh in output space
    radius = np.hypot(dx, dy) / CORNER_RADIUS
    gain = corner_px / CORNER_RADIUS * radius * radius
    u += dx * gain
    v += dy * gain

    ids = []
    for spread in spreads:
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


def set_key(tiles, index):
    column = tiles % TILE_COLUMNS
    row = tiles // TILE_COLUMNS
    return (column & 1) * SETS + INDICES[index][1](column >> 1, row)


# -----------------------------------------------------------------------------
# Lookup window
# -----------------------------------------------------------------------------

# Distinct tiles of one set under every run of LOOKUP_PIXELS, at half-run steps.
def window_worst(ids, index):
    step = LOOKUP_PIXELS // 2
    runs = WIDTH // step - 1
    starts = np.arange(runs) * step
    cols = starts[:, None] + np.arange(LOOKUP_PIXELS)[None, :]
    tiles = np.sort(ids[:, cols].transpose(1, 0, 2).reshape(runs, -1), axis=1)
    first = np.ones_like(tiles, dtype=bool)
    first[:, 1:] = tiles[:, 1:] != tiles[:, :-1]
    key = np.arange(runs)[:, None] * 2 * SETS + set_key(tiles, index)
    return int(np.bincount(key[first], minlength=runs * 2 * SETS).max())


# -----------------------------------------------------------------------------
# Worst case over every band of one pose
# -----------------------------------------------------------------------------

def worst_sets(roll, scale, mesh):
    worst = {index: 0 for index in INDICES}
    worst["live"] = 0
    worst["window"] = 0
    for top in PLACES:
        tile_list = []
        segment_list = []
        for line in range(START_LINES + LEAD_LINES + 1):
            ids = line_tiles(top + line, roll, scale, mesh)
            if line % 3 == 0:
                worst["window"] = max(worst["window"], window_worst(ids, SELECTED))
            for part, segment in enumerate(
                    ids.reshape(ids.shape[0], LINE_SEGMENTS, SEGMENT).transpose(1, 0, 2)):
                unique = np.unique(segment)
                tile_list.append(unique)
                segment_list.append(np.full(unique.size, line * LINE_SEGMENTS + part))

        # Tiles against segments, summed over every band of BAND_SEGMENTS
        tiles, slot = np.unique(np.concatenate(tile_list), return_inverse=True)
        segments = np.concatenate(segment_list)
        present = np.zeros((tiles.size, segments.max() + 2), dtype=np.int32)
        present[slot, segments + 1] = 1
        present = np.cumsum(present, axis=1)
        first = np.arange(STARTS)
        live = (present[:, first + BAND_SEGMENTS] - present[:, first]) > 0

        tile, start = np.nonzero(live)
        half = start * 2 + (tiles[tile] % TILE_COLUMNS & 1)
        worst["live"] = max(worst["live"], int(np.bincount(half).max()))
        for index in INDICES:
            key = start * 2 * SETS + set_key(tiles[tile], index)
            worst[index] = max(worst[index], int(np.bincount(key).max()))
    return worst


# -----------------------------------------------------------------------------
# Live tiles of a half under the model's lens mesh
# -----------------------------------------------------------------------------

def lens_spread(separation):
    return separation / (LENS_STRENGTH * HEIGHT)


# Mesh offsets in 1/64 pixel for every pixel, per chunk of lines
def lens_offsets(separation):
    eye = pa_case.EyeDescription(0)
    eye.mesh = ["lens", repr(LENS_STRENGTH), repr(lens_spread(separation))]
    mesh = pa_case.build_mesh(eye, WIDTH, HEIGHT, None)
    cell_width = WIDTH // 64
    cell_height = HEIGHT // 64
    offsets = []
    for first in range(0, HEIGHT, LENS_CHUNK):
        y, x = np.mgrid[first:first + LENS_CHUNK, 0:WIDTH]
        numerator = pa_ref.mesh_numerator(mesh, x, y, cell_width, cell_height)
        offsets.append((numerator / float(cell_width * cell_height)).astype(np.float32))
    return offsets


# Distinct (segment, tile) pairs of the frame. A pixel adds its tiles only
# where they differ from the pixel before it, because neighbours mostly
# share them and the sort is the slow step.
def lens_uses(roll, scale, offsets):
    a, b, c, d, e, f, g, h, i = pa_ref.pose_from_matrix(pa_ref.pose_matrix(
        roll, scale, (0.0, 0.0), (0.0, 0.0), (WIDTH, HEIGHT), (WIDTH, HEIGHT)))
    tile_count = TILE_COLUMNS * (HEIGHT // TILE)
    segment_start = (np.arange(WIDTH) % SEGMENT) == 0
    segment_list = []
    tile_list = []
    for chunk, first in enumerate(range(0, HEIGHT, LENS_CHUNK)):
        y, x = np.mgrid[first:first + LENS_CHUNK, 0:WIDTH]

        # Channel coordinates in 1/64 pixel, one floor
        w = ((i << 16) + g * x + h * y).astype(np.float64)
        quotient = np.stack([(a * x + b * y + c) * float(1 << 22) / w,
                             (d * x + e * y + f) * float(1 << 22) / w], axis=-1)
        coords = np.floor(quotient[:, :, None, :]
                          + offsets[chunk].reshape(LENS_CHUNK, WIDTH, 3, 2))
        outside = (w < pa_ref.W_MIN) | np.any(
            (coords < pa_ref.COORD_MIN) | (coords >= pa_ref.COORD_LIMIT), axis=(2, 3))

        # Tiles of the four texels, clamp mode
        texel = coords.astype(np.int32) >> 6
        low = np.clip(texel, 0, WIDTH - 1) // TILE
        high = np.clip(texel + 1, 0, WIDTH - 1) // TILE
        ids = np.empty((LENS_CHUNK, WIDTH, 3, 4), dtype=np.int32)
        ids[..., 0] = low[..., 1] * TILE_COLUMNS + low[..., 0]
        ids[..., 1] = low[..., 1] * TILE_COLUMNS + high[..., 0]
        ids[..., 2] = high[..., 1] * TILE_COLUMNS + low[..., 0]
        ids[..., 3] = high[..., 1] * TILE_COLUMNS + high[..., 0]
        ids = ids.reshape(LENS_CHUNK, WIDTH, 12)

        new = np.empty(ids.shape, dtype=bool)
        new[:, 0] = True
        np.not_equal(ids[:, 1:], ids[:, :-1], out=new[:, 1:])
        new[:, segment_start] = True
        new[outside] = False
        line, pixel, _ = np.nonzero(new)
        local = line * LINE_SEGMENTS + pixel // SEGMENT
        key = np.unique(local.astype(np.int64) * tile_count + ids[new])
        segment_list.append(key // tile_count + first * LINE_SEGMENTS)
        tile_list.append(key % tile_count)
    return np.concatenate(segment_list), np.concatenate(tile_list)


# Fuller half over every band of BAND_SEGMENTS in the frame. A use in
# segment s keeps its tile live for bands starting at s - BAND_SEGMENTS + 1
# to s, and only the starts after the tile's previous use are added.
def lens_live(roll, scale, offsets):
    segment, tile = lens_uses(roll, scale, offsets)
    order = np.lexsort((segment, tile))
    segment = segment[order]
    tile = tile[order]
    previous = np.full_like(segment, -BAND_SEGMENTS)
    again = np.zeros(segment.size, dtype=bool)
    again[1:] = tile[1:] == tile[:-1]
    previous[again] = segment[np.nonzero(again)[0] - 1]
    first = np.maximum(np.maximum(segment - BAND_SEGMENTS + 1, previous + 1), 0)

    half = (tile % TILE_COLUMNS) & 1
    change = np.zeros((2, SEGMENTS + 1), dtype=np.int64)
    np.add.at(change, (half, first), 1)
    np.add.at(change, (half, segment + 1), -1)
    live = np.cumsum(change, axis=1)
    start = int(np.argmax(live.max(axis=0)))
    return int(live.max()), start // LINE_SEGMENTS


def lens_sweep(separation):
    offsets = lens_offsets(separation)
    return {(roll, scale): lens_live(roll, scale, offsets)
            for roll in LENS_ROLLS for scale in SCALES}


# Largest separation, in LENS_STEP steps, below the first tabled one that
# overflows a half
def lens_limit(tables):
    fits = [separation for separation in LENS_SEPARATIONS
            if max(cell[0] for cell in tables[separation].values()) <= HALF_SLOTS]
    over = [separation for separation in LENS_SEPARATIONS if separation not in fits]
    if not over:
        return LENS_SEPARATIONS[-1], None
    ceiling = over[0]
    limit = max((separation for separation in fits if separation < ceiling), default=None)
    if limit is None:
        return None, ceiling
    candidate = limit + LENS_STEP
    while candidate < ceiling:
        tables[candidate] = lens_sweep(candidate)
        if max(cell[0] for cell in tables[candidate].values()) > HALF_SLOTS:
            return limit, candidate
        limit = candidate
        candidate += LENS_STEP
    return limit, ceiling


def worst_pose(table):
    return max(table, key=lambda pose: table[pose][0])


def lens_report(tables, limit, ceiling):
    print(f"model lens mesh: strength {LENS_STRENGTH}, live tiles in the fuller half of "
          f"{HALF_SLOTS} slots, worst over roll {LENS_ROLLS[0]:+.1f} to "
          f"{LENS_ROLLS[-1]:+.1f} degrees")
    print(f"{'sep':>6s}{'spread':>8s}" + "".join(f"{scale:>6.2f}" for scale in SCALES)
          + "   worst pose")
    for separation in sorted(tables):
        table = tables[separation]
        cells = "".join(f"{max(table[(roll, scale)][0] for roll in LENS_ROLLS):>6d}"
                        for scale in SCALES)
        roll, scale = worst_pose(table)
        print(f"{separation:>6.2f}{lens_spread(separation):>8.4f}{cells}"
              f"   roll {roll:+5.1f} scale {scale:.2f} line {table[(roll, scale)][1]}")
    print()

    if limit is None:
        print("lens limit: every separation overflows a half")
        return
    roll, scale = worst_pose(tables[limit])
    print(f"lens limit: {limit:.2f} px red to blue (spread {lens_spread(limit):.4f}), "
          f"up to {tables[limit][(roll, scale)][0]} live tiles in a half at roll {roll:+.1f} "
          f"scale {scale:.2f}, lead {LEAD_LINES} lines (reported, not checked)")
    if ceiling is not None:
        roll, scale = worst_pose(tables[ceiling])
        print(f"lens limit: {ceiling:.2f} px needs {tables[ceiling][(roll, scale)][0]} "
              f"live tiles in a half at roll {roll:+.1f} scale {scale:.2f}")
    print()


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

def report(mesh, table):
    print(f"{mesh} mesh: worst set over roll {ROLLS[0]:+.1f} to {ROLLS[-1]:+.1f} degrees")
    print("scale " + "".join(f"{'(' + index + ')':>6s}" for index in INDICES)
          + f"{'half':>7s}{'window':>8s}")
    for scale in SCALES:
        cells = [table[(roll, scale)] for roll in ROLLS]
        row = "".join(f"{max(cell[index] for cell in cells):>6d}" for index in INDICES)
        print(f"{scale:>5.2f} {row}{max(cell['live'] for cell in cells):>7d}"
              f"{max(cell['window'] for cell in cells):>8d}")
    print()

    print(f"{mesh} mesh: index ({SELECTED}) per roll")
    print("roll  " + "".join(f"{scale:>6.2f}" for scale in SCALES))
    for roll in ROLLS:
        print(f"{roll:>+5.1f} " + "".join(f"{table[(roll, scale)][SELECTED]:>6d}"
                                          for scale in SCALES))
    print()


def main():
    tables = {}
    for mesh in MESHES:
        tables[mesh] = {(roll, scale): worst_sets(roll, scale, mesh)
                        for roll in ROLLS for scale in SCALES}

    print(f"Live tiles per set, {WAYS} ways, {SETS} sets per half, "
          f"lead {LEAD_LINES} lines + {QUEUE_PIXELS} px, clamp mode")
    print(f"half: live tiles in the fuller half of {HALF_SLOTS} slots")
    print(f"window: tiles of one set under {LOOKUP_PIXELS} px runs, index ({SELECTED})")
    print()
    for mesh in MESHES:
        report(mesh, tables[mesh])

    print(f"{'':<32s}{'worst set':>18s}{'poses over ' + str(WAYS) + ' ways':>22s}")
    print(f"{'index':<32s}" + "".join(f"{mesh:>9s}" for mesh in MESHES) * 2)
    for index, (name, _) in INDICES.items():
        peaks = "".join(f"{max(cell[index] for cell in tables[mesh].values()):>9d}"
                        for mesh in MESHES)
        over = "".join(f"{sum(cell[index] > WAYS for cell in tables[mesh].values()):>9d}"
                       for mesh in MESHES)
        print(f"({index}) {name:<28s}{peaks}{over}")
    print()

    lens_tables = {separation: lens_sweep(separation) for separation in LENS_SEPARATIONS}
    lens_report(lens_tables, *lens_limit(lens_tables))

    target = tables["identity"].values()
    lens = tables["lens"].values()
    peak = max(cell[SELECTED] for cell in target)
    window = max(cell["window"] for table in tables.values() for cell in table.values())
    print(f"lens mesh: up to {max(cell['live'] for cell in lens)} live tiles in a half "
          f"of {HALF_SLOTS} slots, up to {max(cell[SELECTED] for cell in lens)} in a set "
          f"(capacity limit, not checked)")
    print(f"lookup window: up to {window} tiles of one set, bound {LOOKUP_BOUND}")
    verdict = peak <= WAYS and window <= LOOKUP_BOUND
    print(f"occupancy: {'PASS' if verdict else 'FAIL'}, index ({SELECTED}) "
          f"{INDICES[SELECTED][0]} holds up to {peak} live tiles per set of {WAYS} ways "
          f"with the identity mesh")
    return 0 if verdict else 1


if __name__ == "__main__":
    sys.exit(main())
