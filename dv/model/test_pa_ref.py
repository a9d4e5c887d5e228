#!/usr/bin/python3
# ==============================================================================
# test_pa_ref.py : reference model self-tests
# ==============================================================================

import os
import shutil
import subprocess
import sys
import tempfile
import traceback
from fractions import Fraction

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import pa_compare
import pa_ref

try:
    from scipy.ndimage import map_coordinates as scipy_map_coordinates
except ImportError:
    scipy_map_coordinates = None

TESTS = []


def test(function):
    TESTS.append(function)
    return function


def check(condition, message):
    if not condition:
        raise AssertionError(message)


# ------------------------------------------------------------------------------
# Helpers
# ------------------------------------------------------------------------------

def random_tile(rng, kind):
    if kind == 'noise':
        return rng.integers(0, 1024, (64, 3))
    if kind == 'flat':
        return np.tile(rng.integers(0, 1024, 3), (64, 1))
    if kind == 'narrow':
        width = int(rng.integers(0, 11))
        return (rng.integers(0, 1024, 3) + rng.integers(0, (1 << width), (64, 3))) % 1024
    channels = [np.full(64, rng.integers(0, 1024)), rng.integers(0, 1024, 64),
                (rng.integers(0, 1024) + rng.integers(0, 3, 64)) % 1024]
    order = rng.permutation(3)
    return np.stack([channels[k] for k in order], axis=-1)


def random_image(rng, height, width):
    image = rng.integers(0, 1024, (height, width, 3))
    y, x = np.mgrid[0:height, 0:width]
    smooth = np.stack([(x * 9) % 1024, (y * 7) % 1024, ((x * y) // 3) % 1024], axis=-1)
    rows = (y // 8 + x // 8) % 3
    image = np.where((rows == 0)[..., None], smooth, image)
    image[(y // 8 == 1) & (x // 8 == 2)] = (5, 600, 1023)
    return image


def synthetic_registers(width, height, eb_base=0x40000, hdr_base=0x1000):
    registers = {name: 0 for name in pa_ref.SHADOW_REGISTERS}
    registers.update({'EB_BASE_LO': eb_base, 'HDR_BASE_LO': hdr_base,
                      'SRC_SIZE': width | (height << 16),
                      'BORDER_COLOR': 0x1234567 & 0x3FFFFFFF,
                      'FALLBACK_COLOR': (0x3FF << 20) | 0x3FF})
    return registers


def build_memory(image, encodings=None, registers=None):
    height, width, _ = image.shape
    registers = registers or synthetic_registers(width, height)
    header_area, slots, headers = pa_ref.encode_eye_buffer(image, encodings or {}, 'auto', seed=3)
    memory = pa_ref.Memory()
    memory.write(registers['HDR_BASE_LO'], header_area)
    memory.write(registers['EB_BASE_LO'], slots.ravel())
    return memory, registers, headers


def random_pose(rng, size):
    matrix = pa_ref.pose_matrix(roll=rng.uniform(-30, 30), scale=rng.uniform(0.7, 1.4),
                                shift=(rng.uniform(-6, 6), rng.uniform(-6, 6)),
                                perspective=(rng.uniform(-0.15, 0.15) / size,
                                             rng.uniform(-0.15, 0.15) / size),
                                output_size=(size, size), source_size=(size, size))
    return pa_ref.pose_from_matrix(matrix)


# ------------------------------------------------------------------------------
# Tile codec
# ------------------------------------------------------------------------------

@test
def codec_round_trip_random():
    rng = np.random.default_rng(11)
    counts = {}
    for index in range(1500):
        kind = ('noise', 'flat', 'narrow', 'mixed')[index % 4]
        content = random_tile(rng, kind)
        uniform = bool(np.all(content == content[0]))
        for encoding in ('auto', 'raw', 'residual', 'residual_w10', 'residual_pad') + \
                (('const',) if uniform else ()):
            header, slot = pa_ref.encode_tile(content, encoding, rng)
            decoded = pa_ref.decode_tile(header, slot)
            check(np.array_equal(decoded, content),
                  'tile %d %s %s does not round-trip' % (index, kind, encoding))
            if encoding == 'auto':
                mode = header >> 6
                counts[mode] = counts.get(mode, 0) + 1
                if uniform:
                    check(mode == pa_ref.MODE_CONSTANT, 'uniform tile not constant')
    check(all(counts.get(mode, 0) > 0 for mode in (0, 1, 2)), 'auto missed a mode: %s' % counts)
    return 'auto modes const %d residual %d raw %d' % (counts[0], counts[1], counts[2])


@test
def codec_adversarial_vectors():
    rng = np.random.default_rng(5)
    total = 0
    for name, content, encoding in pa_ref.vector_tiles(7):
        header, slot = pa_ref.encode_tile(content, encoding, rng)
        total += 1
        if encoding in pa_ref.ERROR_ENCODINGS:
            try:
                pa_ref.decode_tile(header, slot)
            except pa_ref.TileError:
                continue
            raise AssertionError('%s decoded without an error' % name)
        decoded = pa_ref.decode_tile(header, slot)
        expected = np.tile(content[0], (64, 1)) if encoding == 'const' else content
        check(np.array_equal(decoded, expected), '%s does not round-trip' % name)
    return '%d vector tiles' % total


@test
def codec_residual_widths():
    rng = np.random.default_rng(2)
    for width in range(11):
        base = rng.integers(0, 1024, 3)
        content = (base + rng.integers(0, 1 << width, (64, 3))) % 1024
        content[0] = base
        content[1] = (base + (1 << width) - 1) % 1024
        header, slot = pa_ref.encode_tile(content, 'residual', rng)
        widths_field = int.from_bytes(slot[:6].tobytes(), 'little')
        widths = [(widths_field >> (14 * channel + 10)) & 0xF for channel in range(3)]
        check(widths == [width] * 3, 'width %d encoded as %s' % (width, widths))
        needed = -(-(48 + 192 * width) // 256)
        check(pa_ref.tile_sectors(header) == needed,
              'width %d stored in %d sectors, need %d' % (width, pa_ref.tile_sectors(header), needed))
        check(np.array_equal(pa_ref.decode_tile(header, slot), content), 'width %d' % width)


@test
def codec_reserved_codes():
    rng = np.random.default_rng(4)
    content = rng.integers(0, 1024, (64, 3))
    flat = np.tile(content[0], (64, 1))
    raw_header, raw_slot = pa_ref.encode_tile(content, 'raw', rng)
    const_header, const_slot = pa_ref.encode_tile(flat, 'const', rng)
    residual_header, residual_slot = pa_ref.encode_tile(flat, 'residual', rng)
    errors = 0
    for header in range(256):
        mode = header >> 6
        sectors = (header & 7) + 1
        slot = (const_slot, residual_slot, raw_slot, raw_slot)[mode]
        legal = (header >> 3) & 7 == 0 and mode != 3 and \
            (mode != 0 or sectors == 1) and (mode != 2 or sectors == 8)
        try:
            pa_ref.decode_tile(header, slot)
            decoded = True
        except pa_ref.TileError:
            decoded = False
            errors += 1
        check(decoded == legal, 'header %02x legal %s decoded %s' % (header, legal, decoded))
    for width in range(11, 16):
        slot = residual_slot.copy()
        slot[1] = (slot[1] & 0xC3) | (width << 2)
        try:
            pa_ref.decode_tile(residual_header, slot)
            raise AssertionError('width %d accepted' % width)
        except pa_ref.TileError:
            errors += 1
    wide = rng.integers(0, 1024, (64, 3))
    header, slot = pa_ref.encode_tile(wide, 'residual_w10', rng)
    for sectors in range(1, 8):
        try:
            pa_ref.decode_tile((header & 0xF8) | (sectors - 1), slot)
            raise AssertionError('%d sectors accepted for 1,968 bits' % sectors)
        except pa_ref.TileError:
            errors += 1
    return '%d error headers and payloads rejected' % errors


@test
def eye_buffer_layout():
    rng = np.random.default_rng(8)
    image = random_image(rng, 48, 72)
    encodings = {(0, 0): 'raw', (1, 0): 'const', (2, 0): 'residual_w10', (3, 5): 'mode3',
                 (8, 4): 'raw_n7'}
    memory, registers, headers = build_memory(image, encodings)
    texels, errors = pa_ref.decode_eye_buffer(memory, 0x40000, 0x1000, 72, 48)
    expected = image.copy()
    expected[0:8, 8:16] = image[0, 8]
    check(np.array_equal(errors, np.isin(np.arange(54).reshape(6, 9), [5 * 9 + 3, 4 * 9 + 8])),
          'error tiles misplaced')
    good = np.repeat(np.repeat(~errors, 8, axis=0), 8, axis=1)
    check(np.array_equal(texels[good], expected[good]), 'decoded eye buffer differs')
    for tile_x, tile_y in ((0, 0), (8, 4), (3, 5), (7, 3)):
        sector = 2 * (tile_y // 4) + tile_x // 8
        byte = 8 * (tile_y % 4) + tile_x % 8
        stored = memory.read(0x1000 + 32 * sector + byte, 1)[0]
        check(stored == headers[tile_y, tile_x], 'header of (%d, %d) misplaced' % (tile_x, tile_y))


@test
def error_ranges_follow_reads():
    rng = np.random.default_rng(9)
    image = random_image(rng, 32, 64)
    encodings = {(1, 0): 'const', (2, 0): 'raw'}
    memory, registers, headers = build_memory(image, encodings)
    slot1 = 0x40000 + 256
    slot2 = 0x40000 + 512
    _, errors = pa_ref.decode_eye_buffer(memory, 0x40000, 0x1000, 64, 32,
                                         ((slot1 + 32, slot1 + 256),))
    check(not errors[0, 1], 'error beyond the one stored sector of a constant tile')
    _, errors = pa_ref.decode_eye_buffer(memory, 0x40000, 0x1000, 64, 32,
                                         ((slot2 + 224, slot2 + 256),))
    check(errors[0, 2] and errors.sum() == 1, 'error in sector 7 of a raw tile missed')
    _, errors = pa_ref.decode_eye_buffer(memory, 0x40000, 0x1000, 64, 32, ((0x1000, 0x1020),))
    check(errors[0:4, 0:8].all() and errors.sum() == 32, 'header sector error not 32 tiles')


# ------------------------------------------------------------------------------
# Mapping
# ------------------------------------------------------------------------------

@test
def identity_mapping_exact():
    y, x = np.mgrid[0:3072:7, 0:3072:5]
    coordinates, outside = pa_ref.map_coordinates(pa_ref.IDENTITY_POSE, x, y)
    check(not outside.any(), 'identity out of range')
    for channel in range(3):
        check(np.array_equal(coordinates[..., 2 * channel], 64 * x) and
              np.array_equal(coordinates[..., 2 * channel + 1], 64 * y), 'identity not exact')
    rng = np.random.default_rng(1)
    image = random_image(rng, 64, 64)
    memory, registers, _ = build_memory(image)
    output, _ = pa_ref.render_frame(memory, registers, [pa_ref.IDENTITY_POSE] * 2, 64, 64)
    check(np.array_equal(output, image), 'identity frame with DITHER 0 differs from the source')


@test
def mapping_exact_against_rationals():
    rng = np.random.default_rng(21)
    mesh = rng.integers(-3000, 3000, (65, 65, 6))
    checked = 0
    near = 0
    for trial in range(12):
        pose = random_pose(rng, 768)
        use_mesh = trial % 2 == 1
        y = rng.integers(0, 768, 400)
        x = rng.integers(0, 768, 400)
        coordinates, outside = pa_ref.map_coordinates(pose, x, y, mesh if use_mesh else None, 12, 12)
        for k in range(len(x)):
            bottom = (pose[8] << 16) + pose[6] * int(x[k]) + pose[7] * int(y[k])
            if bottom < pa_ref.W_MIN:
                check(outside[k], 'W below 2^28 must be out of range')
                continue
            for channel in range(3):
                for axis in range(2):
                    exact, _ = pa_ref.exact_coordinate(pose, int(x[k]), int(y[k]),
                                                       mesh if use_mesh else None, 12, 12,
                                                       channel, axis)
                    exact = min(max(exact, pa_ref.COORD_MIN - 1), pa_ref.COORD_LIMIT)
                    check(coordinates[k, 2 * channel + axis] == exact,
                          'pose %s pixel (%d, %d) gives %d, exact %d' % (
                              pose, x[k], y[k], coordinates[k, 2 * channel + axis], exact))
                    checked += 1
    for shift in range(-5, 6):
        for cell in (8, 12, 48):
            mesh_small = np.full((65, 65, 6), 64 * shift, dtype=np.int64)
            pose = (0x10000, 0, 0x8000, 0, 0x10000, -0x4000, 0, 0, 0x10000)
            y, x = np.mgrid[0:64 * cell:cell + 1, 0:64 * cell:cell - 1]
            coordinates, _ = pa_ref.map_coordinates(pose, x, y, mesh_small, cell, cell)
            check(np.array_equal(coordinates[..., 0], 64 * x + 32 + 64 * shift) and
                  np.array_equal(coordinates[..., 1], 64 * y - 16 + 64 * shift),
                  'exact boundary sums misfloored')
            near += x.size
    return '%d random coordinates and %d boundary sums exact' % (checked, near)


@test
def exact_floor_below_boundary():
    x = 3001
    target = 64 * x + 5
    scale_i = 1 << 29
    inverse = pow(target, -1, 1 << 22)
    g = ((inverse - (scale_i << 16)) * pow(x, -1, 1 << 22)) % (1 << 22)
    big_w = (scale_i << 16) + g * x
    big_x = (target * big_w - 1) >> 22
    a = big_x // x
    pose = (a, 0, big_x - a * x, 0, 1 << 16, 0, g, 0, scale_i)
    exact, _ = pa_ref.exact_coordinate(pose, x, 0)
    check(exact == target - 1, 'construction does not land 1/W below the boundary')
    fixed, _ = pa_ref.map_coordinates(pose, np.array([x]), np.array([0]))
    plain, _ = pa_ref.map_coordinates(pose, np.array([x]), np.array([0]), exact=False)
    check(fixed[0, 0] == target - 1, 'model floors %d, exact %d' % (fixed[0, 0], target - 1))
    return 'sum 1/W below %d: double alone gives %d, model gives %d' % (
        target, plain[0, 0], fixed[0, 0])


@test
def out_of_range_rules():
    x = np.array([0, 10, 100, 700])
    y = np.array([0, 10, 100, 700])
    small = (0x10000, 0, 0, 0, 0x10000, 0, 0, 0, 0x0FFF)
    _, outside = pa_ref.map_coordinates(small, x, y)
    check(outside.all(), 'W below 2^28 not out of range')
    edge = (0x10000, 0, 0, 0, 0x10000, 0, 0, 0, 0x1000)
    _, outside = pa_ref.map_coordinates(edge, np.array([0]), np.array([0]))
    check(not outside.any(), 'W equal to 2^28 out of range')
    for shift, expected in ((-1024, False), (-1025, True), (4095, False), (4096, True)):
        pose = pa_ref.shift_pose(shift, 0)
        _, outside = pa_ref.map_coordinates(pose, np.array([0]), np.array([5]))
        check(bool(outside[0]) == expected, 'shift %d out of range %s' % (shift, outside[0]))
    mesh = np.zeros((65, 65, 6), dtype=np.int64)
    mesh[..., 5] = -64
    pose = pa_ref.shift_pose(0, -1024)
    coordinates, outside = pa_ref.map_coordinates(pose, np.array([3]), np.array([0]), mesh, 8, 8)
    check(coordinates[0, 1] == pa_ref.COORD_MIN and outside.all(),
          'one channel out of range must put the pixel out of range')
    image = np.zeros((64, 64, 3), dtype=np.int64) + 100
    memory, registers, _ = build_memory(image)
    output, _ = pa_ref.render_frame(memory, registers, [pa_ref.shift_pose(-2000, 0)] * 2, 64, 64)
    check(np.all(output == pa_ref.color_to_rgb(registers['BORDER_COLOR'])),
          'out-of-range pixels must take the border color in clamp mode')


@test
def mesh_interpolation_exact():
    rng = np.random.default_rng(31)
    mesh = rng.integers(-32768, 32768, (65, 65, 6))
    checked = 0
    for cell_width, cell_height in ((8, 8), (12, 12), (48, 48), (9, 31)):
        xs = rng.integers(0, 64 * cell_width, 300)
        ys = rng.integers(0, 64 * cell_height, 300)
        numerator = pa_ref.mesh_numerator(mesh, xs, ys, cell_width, cell_height)
        for k in range(len(xs)):
            x, y = int(xs[k]), int(ys[k])
            column, row = x // cell_width, y // cell_height
            u = Fraction(x - column * cell_width, cell_width)
            v = Fraction(y - row * cell_height, cell_height)
            for component in range(6):
                brute = ((1 - u) * (1 - v) * int(mesh[row, column, component]) +
                         u * (1 - v) * int(mesh[row, column + 1, component]) +
                         (1 - u) * v * int(mesh[row + 1, column, component]) +
                         u * v * int(mesh[row + 1, column + 1, component]))
                check(Fraction(int(numerator[k, component]), cell_width * cell_height) == brute,
                      'mesh numerator differs at (%d, %d)' % (x, y))
                double = float(numerator[k, component]) / (cell_width * cell_height)
                check(abs(double - float(brute)) <= 1e-12 * max(1.0, abs(float(brute))),
                      'double mesh offset differs at (%d, %d)' % (x, y))
                checked += 1
    vertex = pa_ref.mesh_numerator(mesh, np.array([24]), np.array([36]), 12, 12)
    check(np.array_equal(vertex[0], 144 * mesh[3, 2]), 'vertex pixel must take the vertex offset')
    return '%d interpolated offsets exact' % checked


@test
def mesh_memory_layout():
    rng = np.random.default_rng(32)
    mesh = rng.integers(-32768, 32768, (65, 65, 6))
    memory = pa_ref.Memory()
    memory.write(0x2000, np.frombuffer(pa_ref.mesh_bytes(mesh), dtype=np.uint8))
    raw = memory.read(0x2000 + 780 * 7 + 12 * 9 + 4, 2)
    check(int.from_bytes(raw.tobytes(), 'little', signed=True) == mesh[7, 9, 2],
          'vertex (9, 7) G dx misplaced')
    loaded = pa_ref.read_mesh(memory, 0x2000, ((0x2000 + 780 * 10 + 20, 0x2000 + 780 * 10 + 52),))
    check(np.all(loaded[10] == 0) and np.array_equal(loaded[11], mesh[11]) and
          np.array_equal(loaded[9], mesh[9]), 'failed mesh row handling')


# ------------------------------------------------------------------------------
# Filter
# ------------------------------------------------------------------------------

@test
def filter_double_matches_integer():
    rng = np.random.default_rng(41)
    texels = rng.integers(0, 1024, (40, 48))
    errors = rng.random((5, 6)) < 0.2
    sx = rng.integers(-200, 48 * 64 + 200, 20000)
    sy = rng.integers(-200, 40 * 64 + 200, 20000)
    for border_mode in (0, 1):
        double = pa_ref.filter_channel(texels, errors, sx, sy, border_mode, 777, 3)
        integer = pa_ref.filter_channel_integer(texels, errors, sx, sy, border_mode, 777, 3)
        check(np.array_equal(double, integer), 'double filter differs from S formula')
    corner = pa_ref.filter_channel(np.full((8, 8), 1023), np.zeros((1, 1), bool),
                                   np.array([63]), np.array([63]), 0, 0, 0)
    check(corner[0] == 16368, 'F range top must be 16,368, got %d' % corner[0])


@test
def scipy_cross_check():
    check(scipy_map_coordinates is not None, 'SciPy not importable under this interpreter')
    rng = np.random.default_rng(51)
    size = 64
    total = 0
    within = 0
    exact = 0
    excluded = 0
    for trial in range(24):
        border_mode = trial % 2
        image = random_image(rng, size, size) if trial % 3 else rng.integers(0, 1024, (size, size, 3))
        registers = synthetic_registers(size, size)
        registers['BORDER_MODE'] = border_mode
        memory, registers, _ = build_memory(image, registers=registers)
        pose = random_pose(rng, size)
        settings = pa_ref.EyeSettings(registers)
        source = pa_ref.Source(memory, settings)
        _, filtered = pa_ref.render_lines(source, settings, pose, 0, size, size, memory)

        a, b, c, d, e, f, g, h, i = pose
        matrix = np.array([[a / 65536.0, b / 65536.0, c / 65536.0],
                           [d / 65536.0, e / 65536.0, f / 65536.0],
                           [g / 2.0 ** 32, h / 2.0 ** 32, i / 65536.0]])
        y, x = np.mgrid[0:size, 0:size].astype(np.float64)
        mapped = np.einsum('ij,jyx->iyx', matrix, np.stack([x, y, np.ones_like(x)]))
        position_x = 64.0 * mapped[0] / mapped[2]
        position_y = 64.0 * mapped[1] / mapped[2]
        keep = (np.abs(position_x - np.rint(position_x)) > 1e-6) & \
               (np.abs(position_y - np.rint(position_y)) > 1e-6)
        keep &= (mapped[2] > 1.0 / 16)
        excluded += int(np.count_nonzero(~keep)) * 3
        sample_x = np.floor(position_x) / 64.0
        sample_y = np.floor(position_y) / 64.0
        border = pa_ref.color_to_rgb(registers['BORDER_COLOR'])
        for channel in range(3):
            plane = image[..., channel].astype(np.float64)
            if border_mode:
                value = scipy_map_coordinates(plane, [sample_y, sample_x], order=1,
                                              mode='grid-constant', cval=float(border[channel]))
            else:
                value = scipy_map_coordinates(plane, [sample_y, sample_x], order=1, mode='nearest')
            reference = np.floor(16.0 * value + 0.5)
            difference = np.abs(reference - filtered[..., channel])[keep]
            total += difference.size
            within += int(np.count_nonzero(difference <= 1))
            exact += int(np.count_nonzero(difference == 0))
    share = within / total
    check(share >= 0.999, 'only %.4f %% within 1 LSB of SciPy' % (100 * share))
    return 'SciPy order 1: %d values, %.4f %% within 1 LSB of 10.4, %.4f %% identical, ' \
           '%d values near 1/64 boundaries excluded' % (total, 100 * share, 100 * exact / total,
                                                       excluded)


@test
def error_tiles_use_fallback():
    image = np.zeros((32, 32, 3), dtype=np.int64) + 200
    memory, registers, _ = build_memory(image, {(1, 1): 'mode3'})
    output, _ = pa_ref.render_frame(memory, registers, [pa_ref.IDENTITY_POSE], 32, 32)
    fallback = pa_ref.color_to_rgb(registers['FALLBACK_COLOR'])
    check(np.all(output[8:16, 8:16] == fallback), 'error tile pixels must be the fallback color')
    check(np.all(output[0:8] == 200) and np.all(output[16:] == 200),
          'pixels outside the error tile changed')

    half = (0x10000, 0, 0x8000, 0, 0x10000, 0x8000, 0, 0, 0x10000)
    output, _ = pa_ref.render_frame(memory, registers, [half], 32, 32)
    for x, y, failed in ((3, 7, 0), (7, 7, 1), (15, 15, 1), (8, 15, 2), (10, 10, 4)):
        total = (4 - failed) * 200 + failed * fallback
        expected = (4 * total + pa_ref.BAYER[y % 4][x % 4]) // 16
        check(np.array_equal(output[y, x], expected),
              'pixel (%d, %d) with %d failed texels: got %s expected %s' % (
                  x, y, failed, output[y, x].tolist(), expected.tolist()))
    return 'fallback texels blended at 5 probe pixels'


# ------------------------------------------------------------------------------
# Compositor and dither
# ------------------------------------------------------------------------------

@test
def dither_modes():
    rng = np.random.default_rng(61)
    color = rng.integers(0, 16384, (9, 13, 3))
    color[0, 0] = 16383
    for mode in (0, 1, 2, 3):
        output = pa_ref.dither(color, mode, first_line=5)
        for line in range(9):
            for x in range(13):
                value = int(pa_ref.BAYER[(line + 5) % 4][x % 4])
                for channel in range(3):
                    c = int(color[line, x, channel])
                    if mode == 1:
                        expected = 4 * min(255, (c + 4 * value) // 64)
                    elif mode == 2:
                        expected = 16 * min(63, (c + 16 * value) // 256)
                    else:
                        expected = min(1023, (c + value) // 16)
                    check(output[line, x, channel] == expected, 'dither %d differs' % mode)
    texels = rng.integers(0, 1024, (8, 8, 3))
    check(np.array_equal(pa_ref.dither(16 * texels, 0), texels), 'identity dither not exact')


@test
def layer_blend():
    rng = np.random.default_rng(71)
    color = rng.integers(0, 16369, (4, 16, 3))
    layer_rgb = rng.integers(0, 1024, (4, 16, 3))
    alpha = rng.integers(0, 1024, (4, 16))
    alpha[0, 0], alpha[0, 1], alpha[0, 2] = 0, 1023, 512
    blended = pa_ref.blend_layer(color, layer_rgb, alpha)
    for line in range(4):
        for x in range(16):
            a = int(alpha[line, x])
            prime = a + a // 512
            for channel in range(3):
                c = int(color[line, x, channel])
                expected = min(16383, 16 * int(layer_rgb[line, x, channel]) +
                               (c * (1024 - prime) + 512) // 1024)
                check(blended[line, x, channel] == expected, 'blend differs')
    check(np.array_equal(blended[0, 1], 16 * layer_rgb[0, 1]), 'alpha 1,023 must be opaque')
    check(np.array_equal(blended[0, 0], np.minimum(16383, 16 * layer_rgb[0, 0] + color[0, 0])),
          'alpha 0 must add the layer')


@test
def layers_in_frame():
    size = 64
    image = np.zeros((size, size, 3), dtype=np.int64) + 512
    memory, registers, _ = build_memory(image)
    base = 0x80000
    stride = 0x60
    pixels = np.zeros((5, 8), dtype=np.uint64)
    for row in range(5):
        for x in range(8):
            value = (row * 100 + x) % 1024
            pixels[row, x] = value | (value << 16) | (value << 32) | (np.uint64(1023) << np.uint64(48))
        memory.write(base + row * stride, np.frombuffer(pixels[row].astype('<u8').tobytes(),
                                                        dtype=np.uint8))
    registers.update({'LAYER2_CTRL': 1, 'LAYER2_BASE_LO': base, 'LAYER2_STRIDE': stride,
                      'LAYER2_POS': 3 | (10 << 16), 'LAYER2_SIZE': 2 | (5 << 16)})
    output, _ = pa_ref.render_frame(memory, registers, [pa_ref.IDENTITY_POSE] * 2, size, size)
    for row in range(5):
        for x in range(8):
            expected = (row * 100 + x) % 1024
            check(np.all(output[10 + row, 12 + x] == expected), 'opaque layer pixel wrong')
    check(np.all(output[9] == 512) and np.all(output[15] == 512) and
          np.all(output[10:15, 11] == 512) and np.all(output[10:15, 20] == 512),
          'layer leaked outside its rectangle')
    output, _ = pa_ref.render_frame(memory, registers, [pa_ref.IDENTITY_POSE] * 2, size, size,
                                    error_ranges=((base + 2 * stride, base + 2 * stride + 32),))
    check(np.all(output[12] == 512), 'failed layer row must be transparent')
    check(np.all(output[11, 12:20] == ((100 + np.arange(8)) % 1024)[:, None]) and
          np.all(output[13, 12:20] == ((300 + np.arange(8)) % 1024)[:, None]),
          'rows next to a failed layer row must keep the layer')


def pixel_composite(image, layers, memory, failed_rows, dither_mode, lines, width):
    """Per-pixel loop over the blend and dither rules, identity pose."""
    output = np.zeros((lines, width, 3), dtype=np.int64)
    for y in range(lines):
        for x in range(width):
            color = [16 * int(image[y, x, channel]) for channel in range(3)]
            for layer in layers:
                first_x = 4 * layer['quad_x']
                row = y - layer['line']
                if not (first_x <= x < first_x + 4 * layer['quads'] and
                        0 <= row < layer['lines']):
                    continue
                if (layer['index'], row) in failed_rows:
                    red = green = blue = alpha = 0
                else:
                    word = int(np.frombuffer(memory.read(
                        layer['base'] + row * layer['stride'] + 8 * (x - first_x), 8).tobytes(),
                        dtype='<u8')[0])
                    red, green, blue = word & 0x3FF, (word >> 16) & 0x3FF, (word >> 32) & 0x3FF
                    alpha = (word >> 48) & 0x3FF
                prime = alpha + alpha // 512
                for channel, value in enumerate((red, green, blue)):
                    color[channel] = min(16383, 16 * value +
                                         (color[channel] * (1024 - prime) + 512) // 1024)
            bayer = int(pa_ref.BAYER[y % 4][x % 4])
            for channel in range(3):
                if dither_mode == 1:
                    output[y, x, channel] = 4 * min(255, (color[channel] + 4 * bayer) // 64)
                elif dither_mode == 2:
                    output[y, x, channel] = 16 * min(63, (color[channel] + 16 * bayer) // 256)
                else:
                    output[y, x, channel] = min(1023, (color[channel] + bayer) // 16)
    return output


@test
def layers_at_edges_and_bounds():
    size = 32
    rng = np.random.default_rng(73)
    image = rng.integers(0, 1024, (size, size, 3))
    memory, registers, _ = build_memory(image)
    stride = 0x400
    placements = [
        # (quad x, line, quads, lines) per case, three layers each
        ((0, 0, 1, 1), (7, 31, 1, 1), (0, 12, 8, 2)),
        ((7, 0, 1, 32), (0, 31, 8, 1), (3, 15, 2, 2)),
        ((2, 4, 0, 10), (2, 4, 3, 0), (2, 40, 3, 5)),
        ((9, 4, 2, 10), (5, 28, 3, 10), (6, 3, 4, 6)),
        ((1, 2, 5, 20), (2, 5, 5, 20), (0, 0, 8, 32)),
    ]
    for case_index, placement in enumerate(placements):
        case_registers = dict(registers)
        layers = []
        for index, (quad_x, line, quads, lines) in enumerate(placement, 1):
            base = 0x200000 + index * 0x20000
            for row in range(max(lines, 1)):
                words = rng.integers(0, 1 << 62, 4 * max(quads, 1), dtype=np.uint64)
                alpha = rng.integers(0, 1024, len(words)).astype(np.uint64)
                alpha[rng.random(len(words)) < 0.3] = 1023
                alpha[rng.random(len(words)) < 0.2] = 0
                words = (words & ~np.uint64(0x3FF << 48)) | (alpha << np.uint64(48))
                memory.write(base + row * stride, np.frombuffer(words.astype('<u8').tobytes(),
                                                                 dtype=np.uint8))
            prefix = 'LAYER%d_' % index
            case_registers.update({prefix + 'CTRL': 1, prefix + 'BASE_LO': base,
                                   prefix + 'STRIDE': stride,
                                   prefix + 'POS': quad_x | (line << 16),
                                   prefix + 'SIZE': quads | (lines << 16)})
            layers.append({'index': index, 'base': base, 'stride': stride, 'quad_x': quad_x,
                           'line': line, 'quads': quads, 'lines': lines})
        dither_mode = case_index % 3
        case_registers['DITHER'] = dither_mode
        failed = set()
        ranges = []
        if case_index == 3:
            # A failed beat in the part of a row right of the output is never read
            ranges = [(layers[2]['base'] + 2 * stride + 64, layers[2]['base'] + 2 * stride + 96)]
        if case_index == 4:
            # One failed beat in a row of each of layers 1 and 3
            failed = {(1, 6), (3, 17)}
            ranges = [(layers[0]['base'] + 6 * stride + 64, layers[0]['base'] + 6 * stride + 96),
                      (layers[2]['base'] + 17 * stride + 224,
                       layers[2]['base'] + 17 * stride + 256)]
        output, _ = pa_ref.render_frame(memory, case_registers, [pa_ref.IDENTITY_POSE], size,
                                        size, tuple(ranges))
        expected = pixel_composite(image, layers, memory, failed, dither_mode, size, size)
        if not np.array_equal(output, expected):
            difference = np.argwhere(np.any(output != expected, axis=-1))[0]
            raise AssertionError('layer case %d differs first at line %d pixel %d' % (
                case_index, difference[0], difference[1]))
    return '%d placements' % len(placements)


@test
def layer_row_pieces():
    width, lines = 1200, 8
    rng = np.random.default_rng(79)
    image = rng.integers(0, 1024, (lines, width, 3))
    memory, registers, _ = build_memory(image)
    base, stride = 0x400000, 0x4000
    opaque = np.uint64(1023) << np.uint64(48)
    for row in range(2):
        words = np.full(1200, np.uint64(700) | opaque, dtype=np.uint64)
        memory.write(base + row * stride, np.frombuffer(words.astype('<u8').tobytes(),
                                                        dtype=np.uint8))
    registers.update({'LAYER1_CTRL': 1, 'LAYER1_BASE_LO': base, 'LAYER1_STRIDE': stride,
                      'LAYER1_POS': 0, 'LAYER1_SIZE': 300 | (2 << 16)})
    failed_beat = ((base + 32 * 260, base + 32 * 261),)
    output, _ = pa_ref.render_frame(memory, registers, [pa_ref.IDENTITY_POSE], width, lines,
                                    failed_beat)
    check(np.all(output[0, :1024, 0] == 700), 'piece before the failed one must keep the layer')
    check(np.array_equal(output[0, 1024:], image[0, 1024:]),
          'piece with the failed beat must be transparent')
    check(np.all(output[1, :, 0] == 700), 'next row must keep the layer')


@test
def layer_bursts_and_reads():
    import pa_case
    base, stride, quads, rows = 0x21000 - 64, 24608, 300, 3
    layer = {'index': 2, 'base': base, 'stride': stride, 'quad_x': 468, 'line': 0,
             'quads': quads + 40, 'lines': rows + 5}
    visible, visible_rows = pa_ref.visible_layer(layer, 3072, rows)
    check((visible, visible_rows) == (300, 3), 'visible part %s' % ((visible, visible_rows),))

    # Bursts cover the row once and end only at 16 beats or at a boundary
    for row in range(rows):
        address = base + row * stride
        bursts = pa_ref.layer_bursts(address, quads)
        quad = 0
        for first, beats in bursts:
            check(first == quad and 1 <= beats <= 16, 'burst %d x %d' % (first, beats))
            start = address + 32 * first
            end = start + 32 * beats
            check(start // 4096 == (end - 1) // 4096, 'burst %x crosses 4 KB' % start)
            check(first // 256 == (first + beats - 1) // 256, 'burst %d crosses a piece' % first)
            check(beats == 16 or end % 4096 == 0 or (first + beats) % 256 == 0 or
                  first + beats == quads, 'burst %d x %d ends early without a boundary' % (
                      first, beats))
            quad += beats
        check(quad == quads, 'row %d bursts cover %d quads' % (row, quad))
    first, beats = pa_ref.layer_bursts(base, quads)[0]
    check(beats == 2, 'first burst must stop at the 4 KB boundary, got %d beats' % beats)

    # Error range of the last read of piece 0 and of one beat of piece 1
    geometry = {2: (base, stride, layer)}
    low, high = pa_case.layer_error_range(geometry, (2, 1, 0, -1, None), 3072, rows)
    last = [burst for burst in pa_ref.layer_bursts(base + stride, quads) if burst[0] < 256][-1]
    check((low, high) == (base + stride + 32 * last[0], base + stride + 32 * 256),
          'last read of piece 0 is %x to %x' % (low, high))
    low, high = pa_case.layer_error_range(geometry, (2, 1, 1, -1, -1), 3072, rows)
    check((low, high) == (base + stride + 32 * 299, base + stride + 32 * 300),
          'last beat of piece 1 is %x to %x' % (low, high))
    for bad in ((2, 3, 0, 0, None), (2, 0, 2, 0, None), (1, 0, 0, 0, None), (2, 0, 0, 0, 40)):
        try:
            pa_case.layer_error_range(geometry, bad, 3072, rows)
            raise AssertionError('err_layer %s must be refused' % (bad,))
        except pa_case.CaseError:
            pass

    # Read log check: the expected bursts pass, every deviation fails
    settings = pa_ref.EyeSettings({'LAYER2_CTRL': 1, 'LAYER2_BASE_LO': base,
                                   'LAYER2_STRIDE': stride,
                                   'LAYER2_POS': layer['quad_x'],
                                   'LAYER2_SIZE': layer['quads'] | (layer['lines'] << 16)})
    log = []
    for row in range(rows):
        for first, beats in pa_ref.layer_bursts(base + row * stride, quads):
            log.append([4, row - 5, 10, 59, base + row * stride + 32 * first, beats])
    log = np.array(log, dtype=np.int64)
    passed, detail = pa_compare.layer_read_check(log, 4, settings, 3072, rows)
    check(passed, 'expected layer reads must pass: %s' % detail)
    check(pa_compare.layer_read_check(log, 3, pa_ref.EyeSettings({}), 3072, rows) is None,
          'a frame without layers and reads has no layer check')
    wrong_id = log.copy()
    wrong_id[3, 3] = 58
    split = np.vstack([log[:7], [4, 0, 0, 59, log[7, 4], 1], [4, 0, 0, 59, log[7, 4] + 32,
                                                              log[7, 5] - 1], log[8:]])
    unused = np.vstack([log, [[4, 0, 0, 61, base, 1]]])
    for name, reads in (('missing read', log[1:]), ('read twice', np.vstack([log, log[:1]])),
                        ('wrong layer ID', wrong_id), ('split burst', split),
                        ('ID 61', unused)):
        passed, detail = pa_compare.layer_read_check(reads, 4, settings, 3072, rows)
        check(not passed, '%s not caught: %s' % (name, detail))
    return '%d reads' % len(log)


def arbitrate(order, held, release):
    """Log rows of the layer reads as section 10.1.2 would grant them.

    Layer held stops after its first release reads until every other layer
    is done, as a layer whose FIFO has filled.
    """
    position = dict.fromkeys(order, 0)
    log = []
    while any(position[index] < len(order[index]) for index in order):
        others_left = any(position[index] < len(order[index]) for index in order if index != held)
        candidates = [(order[index][position[index]][0], index) for index in order
                      if position[index] < len(order[index]) and
                      not (index == held and position[index] >= release and others_left)]
        line, index = min(candidates)
        _, address, beats = order[index][position[index]]
        log.append([2, line - 10, 3 * len(log), pa_compare.LAYER_ID_BASE + index, address, beats])
        position[index] += 1
    return np.array(log, dtype=np.int64)


@test
def layer_read_order_rule():
    width, lines = 3072, 16
    registers = {}
    for index, (base, stride, quad_x, line, quads, rows) in {
            1: (0x100000, 24608, 0, 0, 16, 3),
            2: (0x200000, 24608, 100, 0, 200, 6),
            3: (0x300000, 4096 - 64, 500, 1, 2, 4)}.items():
        prefix = 'LAYER%d_' % index
        registers.update({prefix + 'CTRL': 1, prefix + 'BASE_LO': base, prefix + 'STRIDE': stride,
                          prefix + 'POS': quad_x | (line << 16),
                          prefix + 'SIZE': quads | (rows << 16)})
    settings = pa_ref.EyeSettings(registers)
    layers = {layer['index']: layer for layer in settings.layers}
    order = {index: pa_compare.layer_read_order(layer, width, lines)
             for index, layer in layers.items()}
    ready = [index for index, layer in layers.items()
             if pa_compare.always_ready(layer, width, lines)]
    check(ready == [1, 3], 'always-ready layers %s, expected [1, 3]' % ready)

    # Ready limits: one FIFO of quads, 16 reads
    limits = {'quad_x': 0, 'line': 0, 'base': 0, 'stride': 4096}
    for quads, rows, expected in ((16, 12, True), (16, 13, False), (2, 16, True),
                                  (2, 17, False), (1, 16, True)):
        layer = dict(limits, quads=quads, lines=rows)
        check(pa_compare.always_ready(layer, width, lines + 4) == expected,
              '%d quads x %d rows: always ready must be %s' % (quads, rows, expected))

    def run(log, required=False):
        return pa_compare.layer_order_check(log, 2, settings, width, lines, required)

    # Layer 2 fills its FIFO after line 2
    release = sum(1 for line, _, _ in order[2] if line <= 2)
    good = arbitrate(order, 2, release)
    passed, detail = run(good, required=True)
    check(passed and 'always-ready layers 1, 3' in detail, 'granted order must pass: %s' % detail)
    passed, detail = run(good[:len(good) // 2])
    check(passed, 'aborted frame with the first reads must pass: %s' % detail)
    passed, detail = pa_compare.layer_read_check(good, 2, settings, width, lines)
    check(passed, 'granted order must hold every burst: %s' % detail)
    check(run(good[:0], required=False) is not None, 'enabled layers must be checked')
    check(pa_compare.layer_order_check(good[:0], 2, pa_ref.EyeSettings({}), width, lines) is None,
          'a frame without layers and reads has no order check')

    def rows_of(log, index, line=None):
        return [k for k, row in enumerate(log) if row[3] == pa_compare.LAYER_ID_BASE + index and
                (line is None or row[1] + 10 == line)]

    def move(log, source, target):
        rows = list(log)
        row = rows.pop(source)
        rows.insert(target if target < source else target - 1, row)
        return np.array(rows, dtype=np.int64)

    # Layer 3 line 1 ahead of layer 1 line 0
    jump = move(good, rows_of(good, 3)[0], 0)
    # Layer 2 line 3 ahead of layer 3 line 2
    late = move(good, rows_of(good, 2, 3)[0], rows_of(good, 2, 2)[-1] + 1)
    # Layer 3 line 1 ahead of layer 1 line 1
    tie = move(good, rows_of(good, 3, 1)[0], rows_of(good, 1, 1)[0])
    # Second burst of layer 2 row 0 ahead of its first
    first, second = rows_of(good, 2)[:2]
    swapped = good.copy()
    swapped[[first, second]] = good[[second, first]]
    caught = 0
    for name, log, text in (('later line ahead of a ready layer', jump, 'always-ready layer 1'),
                            ('held layer ahead of a ready layer', late, 'always-ready layer 3'),
                            ('higher layer first on a tie', tie, 'waited with line 1'),
                            ('own reads out of order', swapped, 'expected')):
        passed, detail = run(log)
        check(not passed and text in detail, '%s not caught: %s' % (name, detail))
        check(pa_compare.layer_read_check(log, 2, settings, width, lines)[0],
              '%s must keep every burst' % name)
        caught += 1

    # A layer below the active area is neither read nor waited for
    hidden = pa_ref.EyeSettings(dict(registers, LAYER3_POS=500 | (lines << 16)))
    check(not pa_compare.always_ready(hidden.layers[2], width, lines),
          'a layer with no visible row cannot be always ready')
    passed, detail = pa_compare.layer_order_check(good[good[:, 3] != 60], 2, hidden, width, lines,
                                                  required=True)
    check(passed and 'always-ready layers 1,' in detail,
          'reads of layers 1 and 2 must pass beside a hidden layer: %s' % detail)

    # A frame with no always-ready layer cannot show the order between layers
    wide = pa_ref.EyeSettings(dict(registers, LAYER1_CTRL=0, LAYER3_CTRL=0))
    passed, detail = pa_compare.layer_order_check(good[good[:, 3] == 59], 2, wide, width,
                                                  lines, required=True)
    check(not passed, 'required order without a ready layer must fail: %s' % detail)
    return '%d reads, %d faults caught' % (len(good), caught + 1)


@test
def layer_disable_and_order():
    size = 16
    image = np.full((size, size, 3), 300, dtype=np.int64)
    memory, registers, _ = build_memory(image)
    opaque = np.uint64(1023) << np.uint64(48)
    for index, value in ((1, 100), (2, 200)):
        words = np.full(4, np.uint64(value) | (np.uint64(value) << np.uint64(16)) |
                        (np.uint64(value) << np.uint64(32)) | opaque, dtype=np.uint64)
        memory.write(0x100000 * index, np.frombuffer(words.astype('<u8').tobytes(),
                                                     dtype=np.uint8))
        registers.update({'LAYER%d_BASE_LO' % index: 0x100000 * index,
                          'LAYER%d_STRIDE' % index: 0, 'LAYER%d_POS' % index: 1 | (2 << 16),
                          'LAYER%d_SIZE' % index: 1 | (1 << 16), 'LAYER%d_CTRL' % index: 1})
    output, _ = pa_ref.render_frame(memory, registers, [pa_ref.IDENTITY_POSE], size, size)
    check(np.all(output[2, 4:8] == 200), 'layer 2 must lie above layer 1')
    registers['LAYER2_CTRL'] = 2
    output, _ = pa_ref.render_frame(memory, registers, [pa_ref.IDENTITY_POSE], size, size)
    check(np.all(output[2, 4:8] == 100), 'LAYER2_CTRL bit 0 clear must disable the layer')
    registers['LAYER1_CTRL'] = 0
    output, _ = pa_ref.render_frame(memory, registers, [pa_ref.IDENTITY_POSE], size, size)
    check(np.all(output == 300), 'no layer enabled must leave the eye buffer')


# ------------------------------------------------------------------------------
# Footprint and file formats
# ------------------------------------------------------------------------------

@test
def footprint():
    size = 64
    image = np.zeros((size, size, 3), dtype=np.int64)
    memory, registers, _ = build_memory(image)
    _, mask = pa_ref.render_frame(memory, registers, [pa_ref.IDENTITY_POSE] * 2, size, size,
                                  want_footprint=True)
    check(mask.all(), 'identity footprint must cover every tile')
    registers['BORDER_MODE'] = 1
    _, mask = pa_ref.render_frame(memory, registers, [pa_ref.shift_pose(20, 0)] * 2, size, size,
                                  want_footprint=True)
    check(mask[:, 2:].all() and not mask[:, :2].any(), 'shifted border-mode footprint wrong')
    registers['BORDER_MODE'] = 0
    _, mask = pa_ref.render_frame(memory, registers, [pa_ref.shift_pose(20, 0)] * 2, size, size,
                                  want_footprint=True)
    check(mask[:, 2:].all() and not mask[:, :2].any(), 'shifted clamp footprint wrong')
    _, mask = pa_ref.render_frame(memory, registers, [pa_ref.IDENTITY_POSE], 8, 8,
                                  want_footprint=True)
    check(mask[0:2, 0:2].all() and mask.sum() == 4, 'zero-weight texel tiles must count')


@test
def memory_hex_round_trip():
    rng = np.random.default_rng(81)
    memory = pa_ref.Memory()
    memory.write(0x40, rng.integers(0, 256, 100, dtype=np.uint8))
    memory.write(0x1000 - 7, rng.integers(0, 256, 30, dtype=np.uint8))
    with tempfile.TemporaryDirectory() as directory:
        path = os.path.join(directory, 'mem.hex')
        memory.write_hex(path)
        loaded = pa_ref.Memory.read_hex(path)
        with open(path) as handle:
            first = handle.readline().strip()
            word = handle.readline().strip()
    check(first == '@2', 'first run must start at word 2, got %s' % first)
    check(word[-2:] == '%02x' % memory.read(0x40, 1)[0], 'byte 0 must be the low hex digits')
    check(np.array_equal(loaded.read(0, 0x1100), memory.read(0, 0x1100)), 'hex round trip')


# ------------------------------------------------------------------------------
# Comparison tool
# ------------------------------------------------------------------------------

CASE_TEXT = '''source 64 64
disp 16 24 64 67 30
frames 3
content 0 synthetic
content 1 synthetic
encoding 0 mix 0.3
patch 0 2 2 noise
patch 0 3 2 flat 7 8 9
border 1 color 100 200 300
dither 1 1
warp 1 0 0 roll 5 scale 1.1 lead 300
warp 1 0 1 shift 3 -2 lead -4
warp 1 1 0 shift 1 1
warp 1 1 1 shift -3 2 lead 2
shadow 1 1 BORDER_COLOR 000ffc00
commit_swap 1 1 -5
err_tiles 0 9 12 slverr 1 1
expect 0 0 exact
expect 0 1 exact
expect 0 2 underflow
expect 1 0 accuracy
expect 1 1 exact
expect 1 2 aborted
'''


def write_dumps(comparer, directory, slices, mutate=None):
    case = comparer.case
    for eye, frame, check_name in case.expects:
        if check_name == 'aborted':
            continue
        poses = [case.allowed_tags(eye, frame, s)[slices[eye][(frame, s)]]
                 for s in range(case.slices)]
        registers = case.register_candidates(eye, frame)[-1]
        errors = case.error_ranges(eye, frame)
        output, _ = pa_ref.render_frame(comparer.memory(eye), registers, poses,
                                        case.output_width, case.lines, errors)
        if mutate:
            output = mutate(eye, frame, output, registers)
        with open(os.path.join(directory, 'eye%d_frame%d.hex' % (eye, frame)), 'w') as handle:
            handle.write('\n'.join(pa_ref.quads_to_hex_lines(output)) + '\n')
    for eye in (0, 1):
        with open(os.path.join(directory, 'eye%d_slices.txt' % eye), 'w') as handle:
            for (frame, slice_index), tag in sorted(slices[eye].items()):
                handle.write('%d %d %d\n' % (frame, slice_index, tag))
        with open(os.path.join(directory, 'eye%d_bytes.txt' % eye), 'w') as handle:
            handle.write('0 tile 16384\n0 header 288\n')


def run_compare(case_directory, dump_directory):
    result = subprocess.run([sys.executable, os.path.join(os.path.dirname(__file__), 'pa_compare.py'),
                             case_directory, dump_directory, '--no-traffic'],
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    return result.returncode, result.stdout


@test
def compare_tool():
    import pa_case
    with tempfile.TemporaryDirectory() as directory:
        case_file = os.path.join(directory, 'tiny.case')
        with open(case_file, 'w') as handle:
            handle.write(CASE_TEXT)
        case_directory = os.path.join(directory, 'case')
        pa_case.build_case(case_file, case_directory, content_directory=directory)
        comparer = pa_compare.Comparer(case_directory, directory)
        slices = {0: {}, 1: {}}
        for frame in range(3):
            for s in range(2):
                slices[0][(frame, s)] = 0
        slices[1] = {(0, 0): 1, (0, 1): 0, (1, 0): 2, (1, 1): 4, (2, 0): 4, (2, 1): 4}
        check(sorted(comparer.case.allowed_tags(1, 0, 1)) == [1, 2],
              'allowed tags of frame 0 slice 1: %s' % sorted(comparer.case.allowed_tags(1, 0, 1)))
        slices[1][(0, 1)] = 2

        def underflow(eye, frame, output, registers):
            if (eye, frame) == (0, 2):
                flat = output.reshape(-1, 3)
                flat[1000:] = pa_ref.color_to_rgb(registers['FALLBACK_COLOR'])
                return flat.reshape(output.shape)
            return output

        dumps = os.path.join(directory, 'good')
        os.makedirs(dumps)
        write_dumps(comparer, dumps, slices, underflow)
        code, text = run_compare(case_directory, dumps)
        check(code == 0 and 'compare: 5 passed, 0 failed' in text,
              'clean dumps must pass:\n' + text)

        faults = {
            'bit flip': lambda eye, frame, output, registers:
                underflow(eye, frame, output, registers) if (eye, frame) != (0, 1)
                else np.where(np.arange(output.size).reshape(output.shape) == 777, output ^ 1, output),
            'late fallback garbage': lambda eye, frame, output, registers:
                np.where(np.arange(output.size).reshape(output.shape) > 2000,
                         (output + 5) % 1024, output) if (eye, frame) == (0, 2) else output,
            'accuracy 3 LSB': lambda eye, frame, output, registers:
                underflow(eye, frame, output, registers) if (eye, frame) != (1, 0)
                else np.where(np.arange(output.size).reshape(output.shape) == 5,
                              np.where(output < 512, output + 3, output - 3), output),
        }
        caught = 0
        for name, fault in faults.items():
            dumps = os.path.join(directory, name.replace(' ', '_'))
            os.makedirs(dumps)
            write_dumps(comparer, dumps, slices, fault)
            code, text = run_compare(case_directory, dumps)
            check(code != 0 and '1 failed' in text, 'fault %r not caught:\n%s' % (name, text))
            caught += 1

        dumps = os.path.join(directory, 'bad_tag')
        os.makedirs(dumps)
        bad = {0: dict(slices[0]), 1: dict(slices[1])}
        write_dumps(comparer, dumps, slices, underflow)
        bad[1][(1, 1)] = 1
        with open(os.path.join(dumps, 'eye1_slices.txt'), 'w') as handle:
            for (frame, slice_index), tag in sorted(bad[1].items()):
                handle.write('%d %d %d\n' % (frame, slice_index, tag))
        code, text = run_compare(case_directory, dumps)
        check(code != 0 and 'latched tag 1' in text, 'stale tag not caught:\n' + text)
        caught += 1

        os.remove(os.path.join(dumps, 'eye0_frame1.hex'))
        code, text = run_compare(case_directory, dumps)
        check(code != 0 and 'missing dump' in text, 'missing dump not caught:\n' + text)
        caught += 1

        # Stream check: whole frame and no underflow, pixels not compared
        stream_case = os.path.join(directory, 'stream_case')
        shutil.copytree(case_directory, stream_case)
        case_text = os.path.join(stream_case, 'case.txt')
        with open(case_text) as handle:
            text = handle.read()
        with open(case_text, 'w') as handle:
            handle.write(text.replace('expect 1 1 exact', 'expect 1 1 stream'))
        for name, counter, cut in (('stream', 0, False), ('stream_underflow', 1, False),
                                   ('stream_short', 0, True)):
            dumps = os.path.join(directory, name)
            os.makedirs(dumps)
            write_dumps(comparer, dumps, slices, underflow)
            path = os.path.join(dumps, 'eye1_frame1.hex')
            with open(path) as handle:
                lines = handle.readlines()
            with open(path, 'w') as handle:
                handle.writelines(lines[:-1] if cut else [line[::-1] for line in lines])
            with open(os.path.join(dumps, 'eye1_counters.txt'), 'w') as handle:
                handle.write('1 UNDERFLOWS %d\n' % counter)
            code, text = run_compare(stream_case, dumps)
            if name == 'stream':
                check(code == 0 and 'stream     PASS' in text, 'stream frame must pass:\n' + text)
            else:
                check(code != 0 and 'stream     FAIL' in text, '%s not caught:\n%s' % (name, text))
                caught += 1

        # Exact or underflow: either outcome passes, an unreported underflow fails
        budget_case = os.path.join(directory, 'budget_case')
        shutil.copytree(case_directory, budget_case)
        case_text = os.path.join(budget_case, 'case.txt')
        with open(case_text) as handle:
            text = handle.read()
        with open(case_text, 'w') as handle:
            handle.write(text.replace('expect 0 2 underflow', 'expect 0 2 exact_or_underflow'))
        for name, mutate, counter, good in (('budget_exact', None, 0, True),
                                            ('budget_underflow', underflow, 1, True),
                                            ('budget_unreported', underflow, 0, False)):
            dumps = os.path.join(directory, name)
            os.makedirs(dumps)
            write_dumps(comparer, dumps, slices, mutate)
            with open(os.path.join(dumps, 'eye0_counters.txt'), 'w') as handle:
                handle.write('2 UNDERFLOWS %d\n' % counter)
            code, text = run_compare(budget_case, dumps)
            if good:
                check(code == 0 and 'exact_or_underflow PASS' in text,
                      '%s must pass:\n%s' % (name, text))
            else:
                check(code != 0 and 'exact_or_underflow FAIL' in text,
                      '%s not caught:\n%s' % (name, text))
                caught += 1
    return '%d injected faults caught' % caught


# ------------------------------------------------------------------------------
# Runner
# ------------------------------------------------------------------------------

def main():
    passed = 0
    failed = 0
    for function in TESTS:
        try:
            detail = function()
            passed += 1
            print('PASS %-32s %s' % (function.__name__, detail or ''))
        except Exception as error:
            failed += 1
            print('FAIL %-32s %s' % (function.__name__, error))
            traceback.print_exc(limit=3)
    print('model: %d passed, %d failed' % (passed, failed))
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
