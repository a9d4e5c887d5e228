#!/usr/bin/python3
# ============================================================================
# tile_vectors.py : eye-buffer tile encoder and expected decodes
# ============================================================================
"""Write tile test vectors for the decoder and fill path testbenches.

Usage: tile_vectors.py OUT_FILE SEED [image COLS ROWS RAW_ROWS]

Each tile is encoded from known pixels, so the expected decode is the
source tile itself, or the fallback color for a tile that must fail. The
image form writes one tile per position in raster order, all raw in the
first RAW_ROWS tile rows and mixed below.
"""

import sys

import numpy as np

SECTOR_BYTES = 32
TILE_SECTORS = 8
TILE_PIXELS = 64
FIELD_BITS = 48
WIDTH_MAX = 10
FALLBACK = (0x155, 0x2AA, 0x0F0)

MODE_CONST = 0
MODE_BPR = 1
MODE_RAW = 2
MODE_RSVD = 3


# ============================================================================
# Pixel and header packing
# ============================================================================
def pack_rgb(r, g, b):
    return (int(b) << 20) | (int(g) << 10) | int(r)


def header_byte(mode, sectors, reserved=0):
    return (mode << 6) | (reserved << 3) | (sectors - 1)


def pixel_words(pixels, alpha):
    words = bytearray()
    for p in range(TILE_PIXELS):
        r, g, b = pixels[p]
        word = pack_rgb(r, g, b) | (int(alpha[p]) << 30)
        words += word.to_bytes(4, "little")
    return words


class BitWriter:
    def __init__(self):
        self.value = 0
        self.length = 0

    def put(self, value, width):
        if width:
            self.value |= (int(value) & ((1 << width) - 1)) << self.length
            self.length += width

    def to_bytes(self, size):
        return self.value.to_bytes(size, "little")


# ============================================================================
# Encoders
# ============================================================================
def encode_const(rng):
    color = rng.integers(0, 1024, 3)
    word = pack_rgb(*color) | (int(rng.integers(0, 4)) << 30)
    slot = bytearray(word.to_bytes(4, "little")) + bytearray(rng.bytes(SECTOR_BYTES - 4))
    pixels = np.tile(color, (TILE_PIXELS, 1))
    return header_byte(MODE_CONST, 1), slot, pixels


def encode_raw(rng):
    pixels = rng.integers(0, 1024, (TILE_PIXELS, 3))
    slot = pixel_words(pixels, rng.integers(0, 4, TILE_PIXELS))
    return header_byte(MODE_RAW, TILE_SECTORS), slot, pixels


def encode_bpr(rng, widths, extra_sectors=0, force_sectors=None):
    bases = rng.integers(0, 1024, 3)
    residuals = np.zeros((TILE_PIXELS, 3), dtype=np.int64)
    for c in range(3):
        if widths[c]:
            residuals[:, c] = rng.integers(0, 1 << min(widths[c], WIDTH_MAX), TILE_PIXELS)
    pixels = (bases[None, :] + residuals) % 1024
    bits = BitWriter()
    for c in range(3):
        bits.put(bases[c], 10)
        bits.put(widths[c], 4)
    bits.put(int(rng.integers(0, 64)), 6)
    for p in range(TILE_PIXELS):
        for c in range(3):
            bits.put(residuals[p, c], min(widths[c], WIDTH_MAX))
    need = FIELD_BITS + TILE_PIXELS * sum(widths)
    sectors = -(-need // (8 * SECTOR_BYTES))
    sectors = min(TILE_SECTORS, max(1, sectors) + extra_sectors)
    if force_sectors is not None:
        sectors = force_sectors
    payload = bits.to_bytes(TILE_SECTORS * SECTOR_BYTES)
    used = -(-bits.length // 8)
    slot = bytearray(payload[:used]) + bytearray(rng.bytes(TILE_SECTORS * SECTOR_BYTES - used))
    return header_byte(MODE_BPR, sectors), slot, pixels


# ============================================================================
# Spec rules for a failed tile
# ============================================================================
def header_error(hdr):
    mode = hdr >> 6
    reserved = (hdr >> 3) & 7
    sectors = (hdr & 7) + 1
    if mode == MODE_RSVD or reserved:
        return True
    if mode == MODE_CONST and sectors != 1:
        return True
    if mode == MODE_RAW and sectors != TILE_SECTORS:
        return True
    return False


def payload_error(hdr, slot):
    if hdr >> 6 != MODE_BPR:
        return False
    fields = int.from_bytes(slot[:6], "little")
    widths = [(fields >> (10 + 14 * c)) & 15 for c in range(3)]
    sectors = (hdr & 7) + 1
    if max(widths) > WIDTH_MAX:
        return True
    return FIELD_BITS + TILE_PIXELS * sum(widths) > 8 * SECTOR_BYTES * sectors


# ============================================================================
# Tile mixes
# ============================================================================
def random_widths(rng):
    choice = rng.integers(0, 4)
    if choice == 0:
        return [int(w) for w in rng.integers(0, 11, 3)]
    if choice == 1:
        return [int(w) for w in rng.choice([0, 10], 3)]
    if choice == 2:
        return [10, 10, 10]
    return [0, 0, 0]


def make_tile(rng, kind):
    if kind == "const":
        return encode_const(rng)
    if kind == "raw":
        return encode_raw(rng)
    if kind == "bpr":
        return encode_bpr(rng, random_widths(rng), extra_sectors=int(rng.integers(0, 2)))
    if kind == "bpr_full":
        return encode_bpr(rng, [10, 10, 10])
    if kind == "bpr_zero":
        return encode_bpr(rng, [0, 0, 0])
    if kind == "bad_width":
        widths = [int(w) for w in rng.integers(0, 11, 3)]
        widths[int(rng.integers(0, 3))] = int(rng.integers(11, 16))
        return encode_bpr(rng, widths, force_sectors=TILE_SECTORS)
    if kind == "bad_size":
        widths = [int(w) for w in rng.integers(4, 11, 3)]
        need = -(-(FIELD_BITS + TILE_PIXELS * sum(widths)) // (8 * SECTOR_BYTES))
        return encode_bpr(rng, widths, force_sectors=max(1, need - 1 - int(rng.integers(0, 2))))
    if kind == "bad_header":
        hdr, slot, pixels = make_tile(rng, str(rng.choice(["const", "raw", "bpr"])))
        variant = rng.integers(0, 4)
        if variant == 0:
            hdr = (MODE_RSVD << 6) | (hdr & 0x3F)
        elif variant == 1:
            hdr |= int(rng.integers(1, 8)) << 3
        elif variant == 2:
            hdr = header_byte(MODE_CONST, int(rng.integers(2, 9)))
        else:
            hdr = header_byte(MODE_RAW, int(rng.integers(1, 8)))
        return hdr, slot, pixels
    raise ValueError(kind)


def batches(rng):
    yield "const", ["const"] * 64
    yield "raw", ["raw"] * 64
    yield "bpr_full", ["bpr_full"] * 64
    yield "bpr_zero", ["bpr_zero"] * 64
    yield "bpr_mixed", ["bpr"] * 128
    yield "raw_const", ["raw", "const"] * 48
    yield "bpr_const", ["bpr_full", "const"] * 48
    yield "errors", [str(k) for k in rng.choice(
        ["bad_width", "bad_size", "bad_header", "const", "raw", "bpr"], 96)]
    yield "random", [str(k) for k in rng.choice(
        ["const", "raw", "bpr", "bpr", "bad_width", "bad_size", "bad_header"], 400)]


def tile_lines(rng, kind, allow_rd_err, fallback):
    hdr, slot, pixels = make_tile(rng, kind)
    hdr_err = header_error(hdr)
    rd_err = (not hdr_err) and allow_rd_err and rng.random() < 0.1
    fmt_err = (not hdr_err) and (not rd_err) and payload_error(hdr, slot)
    fail = hdr_err or rd_err or fmt_err
    hdr_fail = hdr_err or fmt_err
    lines = [f"T {hdr:02x} {int(hdr_err)} {int(rd_err)} {int(fail)} {int(hdr_fail)} {int(fmt_err)}"]
    slot = bytes(slot).ljust(TILE_SECTORS * SECTOR_BYTES, b"\0")
    for beat in range(TILE_SECTORS):
        chunk = slot[beat * SECTOR_BYTES:(beat + 1) * SECTOR_BYTES]
        lines.append(int.from_bytes(chunk, "little").to_bytes(32, "big").hex())
    words = [fallback if fail else pack_rgb(*pixels[p]) for p in range(TILE_PIXELS)]
    lines.append(" ".join(f"{w:08x}" for w in words))
    return lines


def main():
    out_file = sys.argv[1]
    seed = int(sys.argv[2])
    rng = np.random.default_rng(seed)
    fallback = pack_rgb(*FALLBACK)
    lines = [f"F {fallback:08x}"]
    if len(sys.argv) > 3 and sys.argv[3] == "image":
        cols, rows, raw_rows = (int(v) for v in sys.argv[4:7])
        lines.append(f"B image {cols * rows}")
        mix = ["const", "raw", "bpr", "bpr", "bpr_full", "bpr_zero", "bad_width", "bad_size",
               "bad_header"]
        weights = np.array([4, 3, 6, 0, 2, 2, 1, 1, 1], dtype=float)
        for ty in range(rows):
            for _ in range(cols):
                kind = "raw" if ty < raw_rows else str(rng.choice(mix, p=weights / weights.sum()))
                lines += tile_lines(rng, kind, False, fallback)
    else:
        for name, kinds in batches(rng):
            lines.append(f"B {name} {len(kinds)}")
            for kind in kinds:
                lines += tile_lines(rng, kind, name in ("errors", "random"), fallback)
    lines.append("E")
    with open(out_file, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
