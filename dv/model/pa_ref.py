#!/usr/bin/python3
# ==============================================================================
# pa_ref.py : Paita-LSR transaction-level reference model
# ==============================================================================

import argparse
import os
import sys
from fractions import Fraction

import numpy as np

# ------------------------------------------------------------------------------
# Constants
# ------------------------------------------------------------------------------

TILE_SIZE       = 8
TILE_PIXELS     = 64
SLOT_BYTES      = 256
SECTOR_BYTES    = 32
WORD_BYTES      = 32
SLICE_LINES     = 32
MESH_VERTICES   = 65
MESH_ROW_BYTES  = 780
LAYER_COUNT     = 3

MODE_CONSTANT   = 0
MODE_RESIDUAL   = 1
MODE_RAW        = 2
MODE_RESERVED   = 3

RESIDUAL_FIELD_BITS = 48

COORD_MIN       = -65536
COORD_LIMIT     = 262144
W_MIN           = 1 << 28

BAYER = np.array([[0, 8, 2, 10],
                  [12, 4, 14, 6],
                  [3, 11, 1, 9],
                  [15, 7, 13, 5]], dtype=np.int64)

IDENTITY_POSE = (0x10000, 0, 0, 0, 0x10000, 0, 0, 0, 0x10000)

SHADOW_REGISTERS = (
    'EB_BASE_LO', 'EB_BASE_HI', 'HDR_BASE_LO', 'HDR_BASE_HI', 'SRC_SIZE',
    'BORDER_MODE', 'BORDER_COLOR', 'FALLBACK_COLOR', 'MESH_BASE_LO',
    'MESH_BASE_HI', 'MESH_CTRL', 'DITHER',
) + tuple('LAYER%d_%s' % (layer, field)
          for layer in range(1, LAYER_COUNT + 1)
          for field in ('CTRL', 'BASE_LO', 'BASE_HI', 'STRIDE', 'POS', 'SIZE'))


# ------------------------------------------------------------------------------
# Pixel words
# ------------------------------------------------------------------------------

def rgb_to_word(rgb, alpha=3):
    rgb = np.asarray(rgb, dtype=np.uint32)
    alpha = np.asarray(alpha, dtype=np.uint32) & 3
    return (rgb[..., 0] & 0x3FF) | ((rgb[..., 1] & 0x3FF) << 10) | \
           ((rgb[..., 2] & 0x3FF) << 20) | (alpha << 30)


def word_to_rgb(word):
    word = np.asarray(word, dtype=np.uint32)
    return np.stack([word & 0x3FF, (word >> 10) & 0x3FF, (word >> 20) & 0x3FF],
                    axis=-1).astype(np.int64)


def color_to_rgb(color):
    return np.array([color & 0x3FF, (color >> 10) & 0x3FF, (color >> 20) & 0x3FF],
                    dtype=np.int64)


def rgb_to_color(rgb):
    return int(rgb[0]) | (int(rgb[1]) << 10) | (int(rgb[2]) << 20)


# ------------------------------------------------------------------------------
# Sparse memory image
# ------------------------------------------------------------------------------

class Memory:
    """Sparse byte memory of 32-byte words. Unwritten bytes read as zero."""

    def __init__(self):
        self.words = {}

    def write(self, address, data):
        data = np.frombuffer(bytes(data), dtype=np.uint8) \
            if not isinstance(data, np.ndarray) else data.astype(np.uint8).ravel()
        offset = 0
        while offset < len(data):
            word_address = (address + offset) // WORD_BYTES
            start = (address + offset) % WORD_BYTES
            count = min(WORD_BYTES - start, len(data) - offset)
            if start == 0 and count == WORD_BYTES:
                break
            self.write_word(word_address, start, data[offset:offset + count])
            offset += count

        # Whole words in one step
        whole = (len(data) - offset) // WORD_BYTES
        if whole:
            first = (address + offset) // WORD_BYTES
            block = data[offset:offset + whole * WORD_BYTES].reshape(whole, WORD_BYTES).copy()
            self.words.update(zip(range(first, first + whole), block))
            offset += whole * WORD_BYTES

        if offset < len(data):
            self.write_word((address + offset) // WORD_BYTES, 0, data[offset:])

    def write_word(self, word_address, start, data):
        word = self.words.get(word_address)
        if word is None:
            word = np.zeros(WORD_BYTES, dtype=np.uint8)
            self.words[word_address] = word
        word[start:start + len(data)] = data

    def read(self, address, length):
        if length <= 0:
            return np.zeros(0, dtype=np.uint8)
        first = address // WORD_BYTES
        last = (address + length - 1) // WORD_BYTES
        zero = np.zeros(WORD_BYTES, dtype=np.uint8)
        words = np.concatenate([self.words.get(word_address, zero)
                                for word_address in range(first, last + 1)])
        start = address - first * WORD_BYTES
        return words[start:start + length].copy()

    def write_hex(self, path, base=0):
        """Writes the words from byte address base on, relative to base."""
        first = base // WORD_BYTES
        with open(path, 'w') as handle:
            previous = None
            for word_address in sorted(self.words):
                if word_address < first:
                    raise ValueError('word %x lies below the base %x' % (word_address, base))
                if previous is None or word_address != previous + 1:
                    handle.write('@%x\n' % (word_address - first))
                handle.write(self.words[word_address][::-1].tobytes().hex() + '\n')
                previous = word_address

    @classmethod
    def read_hex(cls, path, base=0):
        memory = cls()
        offset = base // WORD_BYTES
        word_address = 0
        with open(path) as handle:
            lines = [line.split('//')[0].strip() for line in handle]
        segment = []

        def flush(first, segment):
            if not segment:
                return
            bad = next((line for line in segment if len(line) != 2 * WORD_BYTES), None)
            if bad is not None:
                raise ValueError('%s: bad word line %r' % (path, bad[:20]))
            block = np.frombuffer(bytes.fromhex(''.join(segment)), dtype=np.uint8)
            block = block.reshape(len(segment), WORD_BYTES)[:, ::-1].copy()
            memory.words.update(zip(range(offset + first, offset + first + len(segment)),
                                    block))

        first = 0
        for line in lines:
            if not line:
                continue
            if line.startswith('@'):
                flush(first, segment)
                word_address = first + len(segment)
                segment = []
                first = word_address = int(line[1:], 16)
                continue
            segment.append(line)
        flush(first, segment)
        return memory


def range_overlaps(ranges, low, high):
    return any(low < range_high and range_low < high for range_low, range_high in ranges)


# ------------------------------------------------------------------------------
# Tile codec
# ------------------------------------------------------------------------------

class TileError(Exception):
    pass


def header_byte(mode, sectors):
    return ((mode & 3) << 6) | ((sectors - 1) & 7)


def residual_parameters(values):
    """Base and width of one channel, using the widest circular gap."""
    ordered = np.sort(np.asarray(values, dtype=np.int64))
    gaps = np.empty(len(ordered), dtype=np.int64)
    gaps[:-1] = np.diff(ordered)
    gaps[-1] = ordered[0] + 1024 - ordered[-1]
    widest = len(ordered) - 1 if gaps[-1] == gaps.max() else int(np.argmax(gaps))
    base = int(ordered[(widest + 1) % len(ordered)])
    largest_residual = 1024 - int(gaps[widest])
    return base, int(largest_residual).bit_length()


def residual_parameters_all(values):
    """residual_parameters over the last axis of an array of channel values."""
    ordered = np.sort(np.asarray(values, dtype=np.int64), axis=-1)
    gaps = np.empty(ordered.shape, dtype=np.int64)
    gaps[..., :-1] = np.diff(ordered, axis=-1)
    gaps[..., -1] = ordered[..., 0] + 1024 - ordered[..., -1]
    last = ordered.shape[-1] - 1
    widest = np.where(gaps[..., -1] == gaps.max(axis=-1), last, np.argmax(gaps, axis=-1))
    base = np.take_along_axis(ordered, ((widest + 1) % ordered.shape[-1])[..., None], -1)[..., 0]
    largest_residual = 1024 - np.take_along_axis(gaps, widest[..., None], -1)[..., 0]
    width = sum((largest_residual >= (1 << bit)).astype(np.int64) for bit in range(11))
    return base, width


def residual_bits_needed(widths):
    return RESIDUAL_FIELD_BITS + TILE_PIXELS * sum(widths)


def encode_residual_stream(rgb, bases, widths, sectors, rng=None):
    rgb = np.asarray(rgb, dtype=np.int64).reshape(TILE_PIXELS, 3)
    fields = 0
    for channel in range(3):
        fields |= (bases[channel] & 0x3FF) << (14 * channel)
        fields |= (widths[channel] & 0xF) << (14 * channel + 10)
    if rng is not None:
        fields |= int(rng.integers(0, 64)) << 42
    pieces = [(fields >> np.arange(RESIDUAL_FIELD_BITS)) & 1]
    residual = (rgb - np.asarray(bases, dtype=np.int64)) % 1024
    columns = []
    for channel in range(3):
        width = widths[channel]
        if width:
            columns.append((residual[:, channel, None] >> np.arange(width)) & 1)
    if columns:
        pieces.append(np.hstack(columns).ravel())
    bits = np.concatenate(pieces).astype(np.uint8)
    if len(bits) > sectors * SECTOR_BYTES * 8:
        raise TileError('residual stream of %d bits exceeds %d sectors' % (len(bits), sectors))
    # Unused stream bits are random because the engine must ignore them.
    if rng is None:
        padded = np.zeros(sectors * SECTOR_BYTES * 8, dtype=np.uint8)
    else:
        padded = rng.integers(0, 2, sectors * SECTOR_BYTES * 8, dtype=np.uint8)
    padded[:len(bits)] = bits
    return np.packbits(padded, bitorder='little')


ENCODINGS = ('auto', 'raw', 'const', 'residual', 'residual_w10', 'residual_pad',
             'mode3', 'rsvd_bits', 'const_n2', 'raw_n7', 'residual_short', 'width11')
ERROR_ENCODINGS = ('mode3', 'rsvd_bits', 'const_n2', 'raw_n7', 'residual_short', 'width11')


def encode_tile(rgb, encoding='auto', rng=None, parameters=None):
    """Returns (header, slot bytes) for a tile of 64 x 3 channel values.

    Sectors beyond the stored count, ignored bytes and alpha bits are random,
    so a decoder that uses any of them shows up as a mismatch. parameters
    optionally gives the bases and widths of the three channels.
    """
    rng = rng if rng is not None else np.random.default_rng(0)
    rgb = np.asarray(rgb, dtype=np.int64).reshape(TILE_PIXELS, 3)
    slot = rng.integers(0, 256, SLOT_BYTES, dtype=np.uint8)
    alpha = rng.integers(0, 4, TILE_PIXELS)

    uniform = bool(np.all(rgb == rgb[0]))
    if parameters is None:
        parameters = [residual_parameters(rgb[:, channel]) for channel in range(3)]
    bases = [int(base) for base, _ in parameters]
    widths = [int(width) for _, width in parameters]
    needed = -(-residual_bits_needed(widths) // (SECTOR_BYTES * 8))

    if encoding == 'auto':
        if uniform:
            encoding = 'const'
        elif needed < 8:
            encoding = 'residual'
        else:
            encoding = 'raw'

    if encoding in ('const', 'const_n2', 'mode3'):
        word = rgb_to_word(rgb[0], alpha[0]).astype('<u4')
        slot[0:4] = np.frombuffer(word.tobytes(), dtype=np.uint8)
        if encoding == 'const':
            return header_byte(MODE_CONSTANT, 1), slot
        if encoding == 'const_n2':
            return header_byte(MODE_CONSTANT, 2), slot
        return header_byte(MODE_RESERVED, 1), slot

    if encoding in ('raw', 'raw_n7', 'rsvd_bits'):
        words = rgb_to_word(rgb, alpha).astype('<u4')
        slot[:] = np.frombuffer(words.tobytes(), dtype=np.uint8)
        if encoding == 'raw':
            return header_byte(MODE_RAW, 8), slot
        if encoding == 'raw_n7':
            return header_byte(MODE_RAW, 7), slot
        return header_byte(MODE_RAW, 8) | 0x08, slot

    if encoding == 'residual_w10':
        widths = [10, 10, 10]
        needed = 8
    if encoding in ('residual', 'residual_w10', 'residual_pad', 'residual_short'):
        sectors = needed
        if encoding == 'residual_pad':
            sectors = int(rng.integers(needed + 1, 9)) if needed < 8 else 8
        stream_sectors = sectors
        if encoding == 'residual_short':
            if needed == 1:
                widths = [max(width, 2) for width in widths]
                needed = -(-residual_bits_needed(widths) // (SECTOR_BYTES * 8))
            stream_sectors = needed
            sectors = needed - 1
        stream = encode_residual_stream(rgb, bases, widths, stream_sectors, rng)
        slot[:len(stream)] = stream
        return header_byte(MODE_RESIDUAL, sectors), slot

    if encoding == 'width11':
        stream = encode_residual_stream(rgb, bases, widths, needed, rng)
        slot[:len(stream)] = stream
        slot[1] = (slot[1] & 0xC3) | (11 << 2)
        return header_byte(MODE_RESIDUAL, needed), slot

    raise ValueError('unknown tile encoding %r' % encoding)


def decode_tile(header, slot):
    """Returns 64 x 3 channel values, or raises TileError for an error tile."""
    mode = (header >> 6) & 3
    reserved = (header >> 3) & 7
    sectors = (header & 7) + 1
    slot = np.asarray(slot, dtype=np.uint8)
    if mode == MODE_RESERVED:
        raise TileError('reserved mode')
    if reserved:
        raise TileError('reserved header bits')
    stored = slot[:sectors * SECTOR_BYTES]

    if mode == MODE_CONSTANT:
        if sectors != 1:
            raise TileError('constant tile with %d sectors' % sectors)
        word = np.frombuffer(stored[0:4].tobytes(), dtype='<u4')[0]
        return np.repeat(word_to_rgb(word)[None, :], TILE_PIXELS, axis=0)

    if mode == MODE_RAW:
        if sectors != 8:
            raise TileError('raw tile with %d sectors' % sectors)
        words = np.frombuffer(stored.tobytes(), dtype='<u4')
        return word_to_rgb(words)

    bits = np.unpackbits(stored, bitorder='little').astype(np.int64)
    fields = int(np.dot(bits[:RESIDUAL_FIELD_BITS], 1 << np.arange(RESIDUAL_FIELD_BITS)))
    bases = [(fields >> (14 * channel)) & 0x3FF for channel in range(3)]
    widths = [(fields >> (14 * channel + 10)) & 0xF for channel in range(3)]
    if max(widths) > 10:
        raise TileError('residual width above 10')
    if residual_bits_needed(widths) > sectors * SECTOR_BYTES * 8:
        raise TileError('residual stream longer than %d sectors' % sectors)

    total = sum(widths)
    out = np.repeat(np.asarray(bases, dtype=np.int64)[None, :], TILE_PIXELS, axis=0)
    if total:
        body = bits[RESIDUAL_FIELD_BITS:RESIDUAL_FIELD_BITS + TILE_PIXELS * total]
        body = body.reshape(TILE_PIXELS, total)
        position = 0
        for channel in range(3):
            width = widths[channel]
            if width:
                chunk = body[:, position:position + width]
                out[:, channel] += chunk @ (1 << np.arange(width))
                position += width
    return out % 1024


def tile_sectors(header):
    return (header & 7) + 1


# ------------------------------------------------------------------------------
# Eye buffer layout
# ------------------------------------------------------------------------------

def header_location(tile_x, tile_y, tiles_per_row):
    sectors_per_row = -(-tiles_per_row // 8)
    sector = sectors_per_row * (tile_y // 4) + tile_x // 8
    return sector, 8 * (tile_y % 4) + (tile_x % 8)


def header_area_bytes(width, height):
    tiles_per_row = width // TILE_SIZE
    tile_rows = height // TILE_SIZE
    return SECTOR_BYTES * (-(-tiles_per_row // 8)) * (-(-tile_rows // 4))


def split_tiles(image):
    height, width, _ = image.shape
    tiles = image.reshape(height // 8, 8, width // 8, 8, 3).transpose(0, 2, 1, 3, 4)
    return tiles.reshape(height // 8, width // 8, TILE_PIXELS, 3)


def join_tiles(tiles):
    tile_rows, tiles_per_row = tiles.shape[:2]
    image = tiles.reshape(tile_rows, tiles_per_row, 8, 8, 3).transpose(0, 2, 1, 3, 4)
    return image.reshape(tile_rows * 8, tiles_per_row * 8, 3)


def encode_eye_buffer(image, encodings=None, default='auto', seed=0):
    """Encodes an H x W x 3 image into header sectors and tile slots.

    encodings maps (tx, ty) to a forced encoding name. Returns the header
    area, the slot area (tile raster order) and the per-tile header bytes.
    """
    image = np.asarray(image, dtype=np.int64)
    height, width, _ = image.shape
    if width % 8 or height % 8:
        raise ValueError('source size must be a multiple of 8')
    rng = np.random.default_rng(seed)
    tiles = split_tiles(image)
    tile_rows, tiles_per_row = tiles.shape[:2]
    encodings = encodings or {}

    headers = np.zeros((tile_rows, tiles_per_row), dtype=np.uint8)
    slots = np.zeros((tile_rows * tiles_per_row, SLOT_BYTES), dtype=np.uint8)
    raw_index = []
    raw_alpha = []
    constant_index = []
    constant_slots = []
    constant_alpha = []

    # Channel parameters of every tile at once
    bases, widths = residual_parameters_all(tiles.transpose(0, 1, 3, 2))
    uniform = np.all(tiles == tiles[:, :, :1, :], axis=(2, 3))
    needed = -(-(RESIDUAL_FIELD_BITS + TILE_PIXELS * widths.sum(axis=-1)) // (SECTOR_BYTES * 8))

    for tile_y in range(tile_rows):
        for tile_x in range(tiles_per_row):
            encoding = encodings.get((tile_x, tile_y), default)
            if encoding == 'auto' and not uniform[tile_y, tile_x] and needed[tile_y, tile_x] >= 8:
                encoding = 'raw'
            if encoding == 'raw':
                # Raw and constant tiles are packed together below. Their
                # draws are those of encode_tile, so the image does not depend
                # on the path.
                rng.integers(0, 256, SLOT_BYTES, dtype=np.uint8)
                raw_alpha.append(rng.integers(0, 4, TILE_PIXELS))
                raw_index.append(tile_y * tiles_per_row + tile_x)
                headers[tile_y, tile_x] = header_byte(MODE_RAW, 8)
                continue
            if encoding == 'const' or (encoding == 'auto' and uniform[tile_y, tile_x]):
                constant_slots.append(rng.integers(0, 256, SLOT_BYTES, dtype=np.uint8))
                constant_alpha.append(rng.integers(0, 4, TILE_PIXELS)[0])
                constant_index.append(tile_y * tiles_per_row + tile_x)
                headers[tile_y, tile_x] = header_byte(MODE_CONSTANT, 1)
                continue
            parameters = list(zip(bases[tile_y, tile_x], widths[tile_y, tile_x]))
            header, slot = encode_tile(tiles[tile_y, tile_x], encoding, rng, parameters)
            headers[tile_y, tile_x] = header
            slots[tile_y * tiles_per_row + tile_x] = slot

    if raw_index:
        index = np.asarray(raw_index, dtype=np.int64)
        rgb = tiles.reshape(-1, TILE_PIXELS, 3)[index]
        words = rgb_to_word(rgb, np.asarray(raw_alpha)).astype('<u4')
        slots[index] = words.view(np.uint8).reshape(len(index), SLOT_BYTES)

    if constant_index:
        index = np.asarray(constant_index, dtype=np.int64)
        rgb = tiles.reshape(-1, TILE_PIXELS, 3)[index, 0]
        words = rgb_to_word(rgb, np.asarray(constant_alpha)).astype('<u4')
        slots[index] = np.stack(constant_slots)
        slots[index, 0:4] = words.view(np.uint8).reshape(len(index), 4)

    header_area = np.full(header_area_bytes(width, height), 0xC0, dtype=np.uint8)
    tile_y, tile_x = np.mgrid[0:tile_rows, 0:tiles_per_row]
    sector, byte = header_location(tile_x, tile_y, tiles_per_row)
    header_area[sector * SECTOR_BYTES + byte] = headers
    return header_area, slots, headers


def mode_counts(headers, errors=None):
    counts = {'const': 0, 'residual': 0, 'raw': 0, 'error': 0}
    headers = np.asarray(headers).ravel()
    errors = np.zeros(headers.shape, dtype=bool) if errors is None else np.asarray(errors).ravel()
    for header, failed in zip(headers, errors):
        try:
            decode_tile_header_only(int(header))
        except TileError:
            failed = True
        if failed:
            counts['error'] += 1
        else:
            counts[('const', 'residual', 'raw')[(int(header) >> 6) & 3]] += 1
    return counts


def decode_tile_header_only(header):
    mode = (header >> 6) & 3
    if mode == MODE_RESERVED or (header >> 3) & 7:
        raise TileError('reserved header')
    if mode == MODE_CONSTANT and tile_sectors(header) != 1:
        raise TileError('constant tile length')
    if mode == MODE_RAW and tile_sectors(header) != 8:
        raise TileError('raw tile length')


def ranges_overlap(ranges, low, high):
    """range_overlaps over arrays of [low, high) intervals."""
    hit = np.zeros(np.shape(low), dtype=bool)
    for range_low, range_high in ranges:
        hit |= (low < range_high) & (range_low < high)
    return hit


def decode_eye_buffer(memory, eb_base, hdr_base, width, height, error_ranges=()):
    """Reads every tile as the engine would and returns texels and error mask."""
    tiles_per_row = width // 8
    tile_rows = height // 8
    area = memory.read(hdr_base, header_area_bytes(width, height))
    slot_area = memory.read(eb_base, tiles_per_row * tile_rows * SLOT_BYTES)
    slot_area = slot_area.reshape(tile_rows, tiles_per_row, SLOT_BYTES)
    tiles = np.zeros((tile_rows, tiles_per_row, TILE_PIXELS, 3), dtype=np.int64)

    # Header checks
    tile_y, tile_x = np.mgrid[0:tile_rows, 0:tiles_per_row]
    sector, byte = header_location(tile_x, tile_y, tiles_per_row)
    headers = area[sector * SECTOR_BYTES + byte].astype(np.int64)
    sector_address = hdr_base + sector * SECTOR_BYTES
    mode = (headers >> 6) & 3
    sectors = (headers & 7) + 1
    slot_address = eb_base + SLOT_BYTES * (tile_y * tiles_per_row + tile_x)
    errors = ranges_overlap(error_ranges, sector_address, sector_address + SECTOR_BYTES)
    errors |= (mode == MODE_RESERVED) | (((headers >> 3) & 7) != 0)
    errors |= (mode == MODE_CONSTANT) & (sectors != 1)
    errors |= (mode == MODE_RAW) & (sectors != 8)
    errors |= ranges_overlap(error_ranges, slot_address, slot_address + SECTOR_BYTES * sectors)

    # Raw and constant tiles
    raw = ~errors & (mode == MODE_RAW)
    words = slot_area[raw].reshape(-1, TILE_PIXELS, 4).copy().view('<u4')[..., 0]
    tiles[raw] = word_to_rgb(words)
    constant = ~errors & (mode == MODE_CONSTANT)
    words = slot_area[constant][:, 0:4].copy().view('<u4')[:, 0]
    tiles[constant] = word_to_rgb(words)[:, None, :]

    # Residual tiles one at a time
    for row, column in zip(*np.nonzero(~errors & (mode == MODE_RESIDUAL))):
        try:
            tiles[row, column] = decode_tile(int(headers[row, column]), slot_area[row, column])
        except TileError:
            errors[row, column] = True
    return join_tiles(tiles), errors


# ------------------------------------------------------------------------------
# Register decoding
# ------------------------------------------------------------------------------

def address40(registers, name, low_mask):
    return ((registers.get(name + '_HI', 0) & 0xFF) << 32) | \
           (registers.get(name + '_LO', 0) & low_mask)


class EyeSettings:
    def __init__(self, registers):
        self.registers = dict(registers)
        self.eb_base = address40(registers, 'EB_BASE', 0xFFFFFF00)
        self.hdr_base = address40(registers, 'HDR_BASE', 0xFFFFFFE0)
        size = registers.get('SRC_SIZE', 0)
        self.width = size & 0x1FFF
        self.height = (size >> 16) & 0x1FFF
        self.border_mode = registers.get('BORDER_MODE', 0) & 1
        self.border_color = registers.get('BORDER_COLOR', 0) & 0x3FFFFFFF
        self.fallback_color = registers.get('FALLBACK_COLOR', 0) & 0x3FFFFFFF
        self.mesh_base = address40(registers, 'MESH_BASE', 0xFFFFFFE0)
        mesh_ctrl = registers.get('MESH_CTRL', 0)
        self.mesh_enable = mesh_ctrl & 1
        self.cell_width = (mesh_ctrl >> 8) & 0x7F
        self.cell_height = (mesh_ctrl >> 16) & 0x7F
        self.dither = registers.get('DITHER', 0) & 3
        self.layers = []
        for layer in range(1, LAYER_COUNT + 1):
            prefix = 'LAYER%d_' % layer
            if not registers.get(prefix + 'CTRL', 0) & 1:
                continue
            position = registers.get(prefix + 'POS', 0)
            size = registers.get(prefix + 'SIZE', 0)
            self.layers.append({
                'index': layer,
                'base': address40(registers, prefix + 'BASE', 0xFFFFFFE0),
                'stride': registers.get(prefix + 'STRIDE', 0) & 0xFFE0,
                'quad_x': position & 0x3FF,
                'line': (position >> 16) & 0xFFF,
                'quads': size & 0x3FF,
                'lines': (size >> 16) & 0xFFF,
            })


# ------------------------------------------------------------------------------
# Lens mesh
# ------------------------------------------------------------------------------

def read_mesh(memory, base, error_ranges=()):
    """Returns vertex offsets as [row, column, 6] with rows failed to zero."""
    data = memory.read(base, MESH_VERTICES * MESH_ROW_BYTES)
    mesh = np.frombuffer(data.tobytes(), dtype='<i2').astype(np.int64)
    mesh = mesh.reshape(MESH_VERTICES, MESH_VERTICES, 6)
    for row in range(MESH_VERTICES):
        start = base + row * MESH_ROW_BYTES
        low = start - start % WORD_BYTES
        high = start + MESH_ROW_BYTES
        high += (-high) % WORD_BYTES
        if range_overlaps(error_ranges, low, high):
            mesh[row] = 0
    return mesh


def mesh_bytes(mesh):
    mesh = np.asarray(mesh, dtype=np.int64).reshape(MESH_VERTICES, MESH_VERTICES, 6)
    return mesh.astype('<i2').tobytes()


def mesh_numerator(mesh, x, y, cell_width, cell_height):
    """Exact numerator M of spec 8.2 for every channel and axis: [..., 6]."""
    column = x // cell_width
    row = y // cell_height
    u = (x - cell_width * column)[..., None]
    v = (y - cell_height * row)[..., None]
    return ((cell_width - u) * (cell_height - v) * mesh[row, column] +
            u * (cell_height - v) * mesh[row, column + 1] +
            (cell_width - u) * v * mesh[row + 1, column] +
            u * v * mesh[row + 1, column + 1])


# ------------------------------------------------------------------------------
# Coordinate mapping
# ------------------------------------------------------------------------------

EXACT_MARGIN = 1e-6
SAFE_INT = float(1 << 62)


def map_coordinates(pose, x, y, mesh=None, cell_width=0, cell_height=0, exact=True):
    """Channel coordinates in 1/64 pixel.

    Returns (coordinates [..., 6] as R x, R y, G x, G y, B x, B y, out-of-range mask).
    The homography quotient is formed in double precision and added to the
    exact mesh term before one floor. Sums within EXACT_MARGIN of an integer
    are redone in integers so that the result equals the exact floor.
    """
    a, b, c, d, e, f, g, h, i = (int(value) for value in pose)
    x = np.asarray(x, dtype=np.int64)
    y = np.asarray(y, dtype=np.int64)
    big_x = a * x + b * y + c
    big_y = d * x + e * y + f
    big_w = (i << 16) + g * x + h * y
    small_w = big_w < W_MIN
    safe_w = np.where(small_w, 1 << 32, big_w)

    if mesh is not None:
        numerator = mesh_numerator(mesh, x, y, cell_width, cell_height)
        cells = cell_width * cell_height
    else:
        numerator = np.zeros(x.shape + (6,), dtype=np.int64)
        cells = 1

    scale = float(1 << 22)
    quotient_x = big_x.astype(np.float64) * scale / safe_w.astype(np.float64)
    quotient_y = big_y.astype(np.float64) * scale / safe_w.astype(np.float64)
    homography = np.stack([quotient_x, quotient_y] * 3, axis=-1)
    total = homography + numerator.astype(np.float64) / cells
    coordinates = np.floor(total)

    if exact:
        near = np.abs(total - np.rint(total)) < EXACT_MARGIN
        near &= ~small_w[..., None]
        near &= (total > COORD_MIN - 2) & (total < COORD_LIMIT + 2)
        if near.any():
            index = np.nonzero(near)
            axis = index[-1]
            pixel = index[:-1]
            top = np.where(axis % 2 == 0, big_x[pixel], big_y[pixel])
            bottom = safe_w[pixel]
            term = numerator[index]
            bound = np.maximum(
                np.abs(top.astype(np.float64)) * scale * cells +
                np.abs(term.astype(np.float64)) * np.abs(bottom.astype(np.float64)),
                np.abs(bottom.astype(np.float64)) * cells)
            safe = bound < SAFE_INT
            fixed = np.empty(len(axis), dtype=np.float64)
            if safe.any():
                fixed[safe] = ((top[safe] * (1 << 22) * cells + term[safe] * bottom[safe]) //
                               (bottom[safe] * cells)).astype(np.float64)
            for k in np.nonzero(~safe)[0]:
                fixed[k] = float((int(top[k]) * (1 << 22) * cells + int(term[k]) * int(bottom[k])) //
                                 (int(bottom[k]) * cells))
            coordinates[index] = fixed

    coordinates = np.clip(coordinates, COORD_MIN - 1, COORD_LIMIT).astype(np.int64)
    outside = small_w | np.any((coordinates < COORD_MIN) | (coordinates >= COORD_LIMIT), axis=-1)
    return coordinates, outside


def exact_coordinate(pose, x, y, mesh=None, cell_width=0, cell_height=0, channel=0, axis=0):
    """One channel coordinate with rational arithmetic, for self-tests."""
    a, b, c, d, e, f, g, h, i = (int(value) for value in pose)
    top = (a * x + b * y + c) if axis == 0 else (d * x + e * y + f)
    bottom = (i << 16) + g * x + h * y
    value = Fraction(top * (1 << 22), bottom)
    if mesh is not None:
        numerator = int(mesh_numerator(mesh, np.array(x), np.array(y),
                                       cell_width, cell_height)[2 * channel + axis])
        value += Fraction(numerator, cell_width * cell_height)
    return value.numerator // value.denominator, bottom


# ------------------------------------------------------------------------------
# Bilinear filter
# ------------------------------------------------------------------------------

def filter_channel(texels, tile_errors, sx, sy, border_mode, border_value, fallback_value,
                   footprint=None):
    """10.4 filtered value F of one channel for coordinate arrays sx, sy."""
    height, width = texels.shape
    column0 = sx >> 6
    row0 = sy >> 6
    fraction_x = (sx & 63).astype(np.float64) / 64.0
    fraction_y = (sy & 63).astype(np.float64) / 64.0
    value = np.zeros(sx.shape, dtype=np.float64)
    for step_y in (0, 1):
        for step_x in (0, 1):
            column = column0 + step_x
            row = row0 + step_y
            inside = (column >= 0) & (column < width) & (row >= 0) & (row < height)
            column = np.clip(column, 0, width - 1)
            row = np.clip(row, 0, height - 1)
            texel = texels[row, column].astype(np.float64)
            failed = tile_errors[row >> 3, column >> 3]
            texel = np.where(failed, float(fallback_value), texel)
            if border_mode:
                texel = np.where(inside, texel, float(border_value))
                touched = inside
            else:
                touched = np.ones(sx.shape, dtype=bool)
            if footprint is not None:
                footprint[(row >> 3)[touched], (column >> 3)[touched]] = True
            weight_x = fraction_x if step_x else 1.0 - fraction_x
            weight_y = fraction_y if step_y else 1.0 - fraction_y
            value += texel * weight_x * weight_y
    return np.floor(16.0 * value + 0.5).astype(np.int64)


def filter_channel_integer(texels, tile_errors, sx, sy, border_mode, border_value,
                           fallback_value):
    """Integer form F = floor((S + 128) / 256) of spec 9, for self-tests."""
    height, width = texels.shape
    column0 = sx >> 6
    row0 = sy >> 6
    fraction_x = sx & 63
    fraction_y = sy & 63
    total = np.zeros(sx.shape, dtype=np.int64)
    for step_y in (0, 1):
        for step_x in (0, 1):
            column = column0 + step_x
            row = row0 + step_y
            inside = (column >= 0) & (column < width) & (row >= 0) & (row < height)
            column = np.clip(column, 0, width - 1)
            row = np.clip(row, 0, height - 1)
            texel = np.where(tile_errors[row >> 3, column >> 3], fallback_value,
                             texels[row, column])
            if border_mode:
                texel = np.where(inside, texel, border_value)
            weight_x = fraction_x if step_x else 64 - fraction_x
            weight_y = fraction_y if step_y else 64 - fraction_y
            total += texel * weight_x * weight_y
    return (total + 128) >> 8


# ------------------------------------------------------------------------------
# Compositor and dither
# ------------------------------------------------------------------------------

def blend_layer(color, layer_rgb, layer_alpha):
    """C' = min(16383, 16 L + floor((C (1024 - a') + 512) / 1024))."""
    alpha = layer_alpha + (layer_alpha >> 9)
    return np.minimum(16383, 16 * layer_rgb +
                      ((color * (1024 - alpha[..., None]) + 512) >> 10))


LAYER_PIECE_QUADS = 256
LAYER_BURST_BEATS = 16
PAGE_BYTES        = 4096


def layer_bursts(row_address, quads):
    """Reads of one visible row as (first quad, beats), section 10.1.2.

    A burst holds 16 beats unless it ends early at the end of the row, at a
    4 KB boundary or at the end of a 256-quad piece.
    """
    bursts = []
    quad = 0
    while quad < quads:
        address = row_address + WORD_BYTES * quad
        piece_end = (quad // LAYER_PIECE_QUADS + 1) * LAYER_PIECE_QUADS
        beats = min(LAYER_BURST_BEATS, (PAGE_BYTES - address % PAGE_BYTES) // WORD_BYTES,
                    piece_end - quad, quads - quad)
        bursts.append((quad, beats))
        quad += beats
    return bursts


def visible_layer(layer, output_width, lines):
    """Visible quads per row and visible rows of a layer, section 10.1.1."""
    quads = max(0, min(layer['quads'], output_width // 4 - layer['quad_x']))
    rows = max(0, min(layer['lines'], lines - layer['line']))
    return quads, rows


def read_layer_rows(memory, layer, first_line, line_count, error_ranges=(), output_width=None):
    """Layer pixels of output lines [first_line, first_line + line_count).

    Only the quads left of the output's right edge are read. A failed beat
    makes its piece of up to 256 quads transparent, from the row's first
    quad on.
    """
    quads = layer['quads']
    if output_width is not None:
        quads = max(0, min(quads, output_width // 4 - layer['quad_x']))
    width = 4 * quads
    rgb = np.zeros((line_count, width, 3), dtype=np.int64)
    alpha = np.zeros((line_count, width), dtype=np.int64)
    covered = np.zeros(line_count, dtype=bool)
    if quads == 0:
        return rgb, alpha, covered
    for index in range(line_count):
        row = first_line + index - layer['line']
        if row < 0 or row >= layer['lines']:
            continue
        covered[index] = True
        address = layer['base'] + row * layer['stride']
        words = np.frombuffer(memory.read(address, 32 * quads).tobytes(), dtype='<u8').copy()
        for piece in range(0, quads, LAYER_PIECE_QUADS):
            stop = min(quads, piece + LAYER_PIECE_QUADS)
            if range_overlaps(error_ranges, address + 32 * piece, address + 32 * stop):
                words[4 * piece:4 * stop] = 0
        rgb[index, :, 0] = words & 0x3FF
        rgb[index, :, 1] = (words >> 16) & 0x3FF
        rgb[index, :, 2] = (words >> 32) & 0x3FF
        alpha[index] = (words >> 48) & 0x3FF
    return rgb, alpha, covered


def dither(color, dither_mode, first_line=0):
    lines, width, _ = color.shape
    rows = (np.arange(lines) + first_line) % 4
    matrix = BAYER[rows][:, np.arange(width) % 4][..., None]
    if dither_mode == 1:
        return 4 * np.minimum(255, (color + 4 * matrix) >> 6)
    if dither_mode == 2:
        return 16 * np.minimum(63, (color + 16 * matrix) >> 8)
    return np.minimum(1023, (color + matrix) >> 4)


# ------------------------------------------------------------------------------
# Frame rendering
# ------------------------------------------------------------------------------

class Source:
    """Decoded eye buffer and mesh as seen by one frame."""

    def __init__(self, memory, settings, error_ranges=()):
        self.settings = settings
        self.texels, self.tile_errors = decode_eye_buffer(
            memory, settings.eb_base, settings.hdr_base, settings.width, settings.height,
            error_ranges)
        self.mesh = None
        if settings.mesh_enable:
            self.mesh = read_mesh(memory, settings.mesh_base, error_ranges)


def render_lines(source, settings, pose, first_line, line_count, output_width,
                 memory=None, error_ranges=(), footprint=None):
    """Output channels O[line, x, 3] of the given active lines, and F values."""
    y, x = np.mgrid[first_line:first_line + line_count, 0:output_width]
    coordinates, outside = map_coordinates(pose, x, y, source.mesh, settings.cell_width,
                                      settings.cell_height)
    border = color_to_rgb(settings.border_color)
    fallback = color_to_rgb(settings.fallback_color)
    filtered = np.zeros((line_count, output_width, 3), dtype=np.int64)
    inside = ~outside
    for channel in range(3):
        filtered[..., channel] = 16 * border[channel]
        if inside.any():
            filtered[..., channel][inside] = filter_channel(
                source.texels[..., channel], source.tile_errors,
                coordinates[..., 2 * channel][inside], coordinates[..., 2 * channel + 1][inside],
                settings.border_mode, border[channel], fallback[channel], footprint)

    color = filtered.copy()
    for layer in settings.layers:
        rgb, alpha, covered = read_layer_rows(memory, layer, first_line, line_count,
                                              error_ranges, output_width)
        start = 4 * layer['quad_x']
        stop = min(output_width, start + rgb.shape[1])
        if stop <= start:
            continue
        lines = covered
        region = color[lines, start:stop]
        color[lines, start:stop] = blend_layer(region, rgb[lines, :stop - start],
                                               alpha[lines, :stop - start])
    return dither(color, settings.dither, first_line), filtered


def render_frame(memory, registers, poses, output_width, lines, error_ranges=(),
                 want_footprint=False, source=None):
    """Returns (output [lines, width, 3], footprint tile mask or None).

    poses is a list with one 9-coefficient pose per slice.
    """
    settings = EyeSettings(registers)
    if source is None:
        source = Source(memory, settings, error_ranges)
    footprint = None
    if want_footprint:
        footprint = np.zeros((settings.height // 8, settings.width // 8), dtype=bool)
    output = np.zeros((lines, output_width, 3), dtype=np.int64)
    slices = -(-lines // SLICE_LINES)
    for slice_index in range(slices):
        first = slice_index * SLICE_LINES
        count = min(SLICE_LINES, lines - first)
        output[first:first + count], _ = render_lines(
            source, settings, poses[slice_index], first, count, output_width,
            memory, error_ranges, footprint)
    return output, footprint


def quads_to_hex_lines(output):
    words = (output[..., 0] | (output[..., 1] << 10) | (output[..., 2] << 20)).reshape(-1, 4)
    return ['%030x' % (int(q[0]) | (int(q[1]) << 30) | (int(q[2]) << 60) | (int(q[3]) << 90))
            for q in words]


# ------------------------------------------------------------------------------
# Pose construction
# ------------------------------------------------------------------------------

def pose_matrix(roll=0.0, scale=1.0, shift=(0.0, 0.0), perspective=(0.0, 0.0),
                output_size=(768, 768), source_size=(768, 768)):
    """Output-to-source homography in floating point.

    scale is the magnification, so the source step per output pixel is
    1 / scale. Perspective terms are per output pixel about the center.
    """
    output_center = np.array([(output_size[0] - 1) / 2.0, (output_size[1] - 1) / 2.0])
    source_center = np.array([(source_size[0] - 1) / 2.0, (source_size[1] - 1) / 2.0])
    angle = np.radians(roll)
    rotation = np.array([[np.cos(angle), -np.sin(angle)],
                         [np.sin(angle), np.cos(angle)]]) / scale
    to_center = np.array([[1, 0, -output_center[0]], [0, 1, -output_center[1]], [0, 0, 1.0]])
    tilt = np.array([[1, 0, 0], [0, 1, 0], [perspective[0], perspective[1], 1.0]])
    linear = np.eye(3)
    linear[:2, :2] = rotation
    place = np.array([[1, 0, source_center[0] + shift[0]],
                      [0, 1, source_center[1] + shift[1]], [0, 0, 1.0]])
    matrix = place @ linear @ tilt @ to_center
    return matrix / matrix[2, 2]


def pose_from_matrix(matrix):
    matrix = np.asarray(matrix, dtype=np.float64) / matrix[2, 2]
    coefficients = [
        round(matrix[0, 0] * 65536), round(matrix[0, 1] * 65536), round(matrix[0, 2] * 65536),
        round(matrix[1, 0] * 65536), round(matrix[1, 1] * 65536), round(matrix[1, 2] * 65536),
        round(matrix[2, 0] * 2.0 ** 32), round(matrix[2, 1] * 2.0 ** 32), 65536]
    for value in coefficients:
        if not -(1 << 31) <= value < (1 << 31):
            raise ValueError('pose coefficient %d out of 32-bit range' % value)
    return tuple(int(value) for value in coefficients)


def shift_pose(shift_x, shift_y):
    return (0x10000, 0, int(shift_x) << 16, 0, 0x10000, int(shift_y) << 16, 0, 0, 0x10000)


# ------------------------------------------------------------------------------
# Tile vectors for the decoder testbench
# ------------------------------------------------------------------------------

VECTOR_FALLBACK = 0x3FF003FF


def vector_tiles(seed):
    """(name, 64 x 3 content, encoding) list covering every mode and error."""
    rng = np.random.default_rng(seed)
    cases = []

    def add(name, content, encoding):
        cases.append((name, np.asarray(content, dtype=np.int64).reshape(TILE_PIXELS, 3), encoding))

    noise = rng.integers(0, 1024, (TILE_PIXELS, 3))
    flat = np.tile(rng.integers(0, 1024, 3), (TILE_PIXELS, 1))
    add('incompressible', noise, 'auto')
    add('constant after incompressible', flat, 'auto')
    add('constant black', np.zeros((TILE_PIXELS, 3)), 'const')
    add('constant white', np.full((TILE_PIXELS, 3), 1023), 'const')
    add('uniform as residual, widths 0', flat, 'residual')
    add('uniform as residual, widths 10', flat, 'residual_w10')
    add('noise as residual, widths 10', noise, 'residual_w10')
    add('noise as raw', noise, 'raw')

    for width in range(11):
        spread = (1 << width) - 1
        base = rng.integers(0, 1024, 3)
        content = (base + rng.integers(0, spread + 1, (TILE_PIXELS, 3))) % 1024
        content[0] = base
        content[1] = (base + spread) % 1024
        add('residual width %d all channels' % width, content, 'residual')

    mixed = np.zeros((TILE_PIXELS, 3), dtype=np.int64)
    mixed[:, 0] = 700
    mixed[:, 1] = rng.integers(0, 4, TILE_PIXELS)
    mixed[:, 2] = rng.integers(0, 1024, TILE_PIXELS)
    add('residual widths 0 2 10', mixed, 'residual')
    wrap = (1020 + rng.integers(0, 8, (TILE_PIXELS, 3))) % 1024
    add('residual wrapping past 1023', wrap, 'residual')
    ramp = (np.arange(TILE_PIXELS)[:, None] * np.array([1, 3, 7])) % 1024
    add('residual ramp', ramp, 'residual')
    add('residual with spare sectors', ramp, 'residual_pad')

    for encoding in ERROR_ENCODINGS:
        add('error %s' % encoding, rng.integers(0, 1024, (TILE_PIXELS, 3)), encoding)

    for index in range(24):
        kind = rng.integers(0, 4)
        if kind == 0:
            content = rng.integers(0, 1024, (TILE_PIXELS, 3))
        elif kind == 1:
            content = (rng.integers(0, 1024, 3) +
                       rng.integers(0, 1 << rng.integers(0, 9), (TILE_PIXELS, 3))) % 1024
        elif kind == 2:
            content = np.tile(rng.integers(0, 1024, 3), (TILE_PIXELS, 1))
        else:
            gradient = np.arange(TILE_PIXELS)[:, None] * rng.integers(0, 5, 3)
            content = (rng.integers(0, 1024, 3) + gradient) % 1024
        add('random %d' % index, content, 'auto')
    return cases


def write_tile_vectors(directory, seed):
    os.makedirs(directory, exist_ok=True)
    rng = np.random.default_rng(seed + 1)
    fallback = color_to_rgb(VECTOR_FALLBACK)
    records = []
    for name, content, encoding in vector_tiles(seed):
        header, slot = encode_tile(content, encoding, rng)
        try:
            decoded = decode_tile(header, slot)
            error = 0
        except TileError:
            decoded = np.repeat(fallback[None, :], TILE_PIXELS, axis=0)
            error = 1
        if not error and not np.array_equal(decoded, content) and encoding != 'const':
            raise AssertionError('tile vector %r does not round-trip' % name)
        records.append((name, header, slot, decoded, error))

    with open(os.path.join(directory, 'tv_header.hex'), 'w') as headers, \
            open(os.path.join(directory, 'tv_sectors.hex'), 'w') as sectors, \
            open(os.path.join(directory, 'tv_decoded.hex'), 'w') as decoded_file, \
            open(os.path.join(directory, 'tv_error.hex'), 'w') as errors, \
            open(os.path.join(directory, 'tv_list.txt'), 'w') as listing:
        listing.write('# index header sectors error name\n')
        for index, (name, header, slot, decoded, error) in enumerate(records):
            headers.write('%02x\n' % header)
            for sector in range(8):
                sectors.write(slot[32 * sector:32 * sector + 32][::-1].tobytes().hex() + '\n')
            words = decoded[:, 0] | (decoded[:, 1] << 10) | (decoded[:, 2] << 20)
            value = 0
            for pixel in range(TILE_PIXELS):
                value |= int(words[pixel]) << (30 * pixel)
            decoded_file.write('%0480x\n' % value)
            errors.write('%d\n' % error)
            listing.write('%3d %02x %d %d %s\n' % (index, header, tile_sectors(header), error, name))
    return len(records)


# ------------------------------------------------------------------------------
# Command line
# ------------------------------------------------------------------------------

def main(argv=None):
    parser = argparse.ArgumentParser(description='Paita-LSR reference model tools')
    commands = parser.add_subparsers(dest='command', required=True)
    tilevec = commands.add_parser('tilevec', help='write tile codec vectors')
    tilevec.add_argument('--out', required=True)
    tilevec.add_argument('--seed', type=int, default=1)
    arguments = parser.parse_args(argv)
    if arguments.command == 'tilevec':
        count = write_tile_vectors(arguments.out, arguments.seed)
        print('tilevec: %d tiles written to %s' % (count, arguments.out))
    return 0


if __name__ == '__main__':
    sys.exit(main())
