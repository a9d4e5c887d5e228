#!/usr/bin/python3
# ==============================================================================
# pa_case.py : test case directory builder
# ==============================================================================

import argparse
import os
import shlex
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import pa_content
import pa_ref

REPOSITORY = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
DEFAULT_CONTENT = os.path.join(REPOSITORY, 'build', 'content')

PASS_THROUGH = ('disp', 'frames', 'pose', 'commit_lead', 'axi', 'err', 'stall', 'reset',
                'expect', 'toggle', 'shadow', 'commit_swap', 'amplify', 'lead_min', 'restart', 'irq',
                'w1c', 'restart_at', 'dbg_start')
EXTRA_REGISTERS = ('PREFETCH',)
DEBUG_READ_TARGETS = ('hdr_cache',)
DEFAULT_PREFETCH = 4


class CaseError(Exception):
    pass


# ------------------------------------------------------------------------------
# Description parsing
# ------------------------------------------------------------------------------

def parse_number(text):
    return int(text, 0)


def parse_color(words):
    red, green, blue = (parse_number(word) for word in words[:3])
    return red | (green << 10) | (blue << 20)


class EyeDescription:
    def __init__(self, eye):
        self.eye = eye
        self.content = 'testsrc2'
        self.encoding = 'auto'
        self.raw_share = 0.0
        self.patches = []
        self.codes = {}
        self.mesh = None
        self.mesh_enable = 0
        self.border_mode = 0
        self.border_color = 0
        self.fallback_color = (0x3FF << 20) | 0x3FF if eye == 0 else (0x3FF << 10)
        self.dither = 0
        self.layers = []
        self.placement = {}
        self.registers = {}
        self.poses = []
        self.errors = []
        self.layer_errors = []


class CaseDescription:
    def __init__(self, name):
        self.name = name
        self.source = (768, 768)
        self.display = (192, 200, 768, 776, 400)
        self.seed = 1
        self.eyes = [EyeDescription(0), EyeDescription(1)]
        self.enables = {}
        self.lines = []


def parse_warp_options(words):
    options = {'roll': 0.0, 'scale': 1.0, 'shift': (0.0, 0.0), 'persp': (0.0, 0.0),
               'lead': None}
    index = 0
    while index < len(words):
        key = words[index]
        if key in ('roll', 'scale'):
            options[key] = float(words[index + 1])
            index += 2
        elif key in ('shift', 'persp'):
            options[key] = (float(words[index + 1]), float(words[index + 2]))
            index += 3
        elif key == 'lead':
            options['lead'] = int(words[index + 1])
            index += 2
        else:
            raise CaseError('unknown warp option %r' % key)
    return options


def parse_motion_options(words):
    options = {'roll': 0.0, 'scale': 1.0, 'shift': (0.0, 0.0), 'persp': (0.0, 0.0), 'roll_step': 0.0,
               'shift_step': (0.0, 0.0), 'lead': None, 'jitter': (0, 0.0), 'seed': 1}
    index = 0
    while index < len(words):
        key = words[index]
        if key in ('roll', 'scale', 'roll_step'):
            options[key] = float(words[index + 1])
            index += 2
        elif key in ('shift', 'shift_step', 'persp'):
            options[key] = (float(words[index + 1]), float(words[index + 2]))
            index += 3
        elif key == 'lead':
            options['lead'] = (int(words[index + 1]), int(words[index + 2]))
            index += 3
        elif key == 'jitter':
            options['jitter'] = (int(words[index + 1]), float(words[index + 2]))
            index += 3
        elif key == 'seed':
            options['seed'] = int(words[index + 1])
            index += 2
        else:
            raise CaseError('unknown motion option %r' % key)
    return options


def parse_debug_reads(words):
    eye, target, low, high = int(words[0]), words[1], int(words[2]), int(words[3])
    if len(words) != 4 or eye not in (0, 1):
        raise CaseError('debug_reads takes an eye, a target and the shortest and longest interval')
    if target not in DEBUG_READ_TARGETS:
        raise CaseError('debug_reads target %r is not one of %s' % (
            target, ', '.join(DEBUG_READ_TARGETS)))
    if not 1 <= low <= high:
        raise CaseError('debug_reads interval %d to %d is empty' % (low, high))


def parse_description(path):
    name = os.path.splitext(os.path.basename(path))[0]
    case = CaseDescription(name)
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.split('#')[0].strip()
            if not text:
                continue
            words = shlex.split(text)
            key = words[0]
            try:
                parse_line(case, key, words[1:])
            except (IndexError, ValueError, KeyError) as error:
                raise CaseError('%s:%d: cannot parse %r (%s)' % (path, number, text, error))
    return case


def parse_line(case, key, words):
    if key == 'source':
        case.source = (parse_number(words[0]), parse_number(words[1]))
        return
    if key == 'seed':
        case.seed = parse_number(words[0])
        return
    if key == 'disp':
        case.display = tuple(parse_number(word) for word in words[:5])
        return
    if key in PASS_THROUGH:
        case.lines.append(' '.join([key] + words))
        return
    if key == 'debug_reads':
        parse_debug_reads(words)
        case.lines.append(' '.join([key] + words))
        return

    eye = case.eyes[int(words[0])]
    rest = words[1:]
    if key == 'eye':
        if rest[0] == 'en':
            case.enables[eye.eye] = int(rest[1])
        elif rest[0] == 'reg':
            eye.registers[rest[1]] = int(rest[2], 16)
        else:
            raise CaseError('unknown eye field %r' % rest[0])
    elif key == 'content':
        eye.content = rest[0]
    elif key == 'encoding':
        eye.encoding = rest[0]
        if rest[0] == 'mix':
            eye.raw_share = float(rest[1])
    elif key == 'patch':
        eye.patches.append((int(rest[0]), int(rest[1]), rest[2], rest[3:]))
    elif key == 'code':
        if rest[2] not in pa_ref.ENCODINGS:
            raise CaseError('unknown tile encoding %r' % rest[2])
        eye.codes[(int(rest[0]), int(rest[1]))] = rest[2]
    elif key == 'mesh':
        eye.mesh = rest
        eye.mesh_enable = 0 if 'disabled' in rest else 1
    elif key == 'border':
        eye.border_mode = 1 if rest[0] == 'color' else 0
        if rest[0] == 'color':
            eye.border_color = parse_color(rest[1:4])
    elif key == 'fallback':
        eye.fallback_color = parse_color(rest[0:3])
    elif key == 'dither':
        eye.dither = int(rest[0])
    elif key == 'layer':
        settings = tuple(int(word, 0) for word in rest[:6])
        stride = None
        if len(rest) > 6:
            if rest[6] != 'stride' or len(rest) != 8:
                raise CaseError('unknown layer option %r' % ' '.join(rest[6:]))
            stride = int(rest[7], 0)
            if stride % 32 or not 0 <= stride <= 0xFFE0:
                raise CaseError('layer stride %d is not a multiple of 32 up to 0xFFE0' % stride)
        eye.layers.append(settings + (stride,))
    elif key == 'place':
        eye.placement[rest[0]] = int(rest[1], 0)
    elif key == 'warp':
        eye.poses.append(('warp', int(rest[0]), int(rest[1]), parse_warp_options(rest[2:])))
    elif key == 'warp_sweep':
        frame, first, last, largest = (int(word) for word in rest[0:4])
        lead_start, lead_step = int(rest[4]), int(rest[5])
        for index, slice_index in enumerate(range(first, last + 1)):
            shift = ((5 * slice_index + 3 * frame) % (2 * largest + 1)) - largest
            options = parse_warp_options([])
            options['shift'] = (float(shift), float((slice_index % 3) - 1))
            options['lead'] = lead_start + index * lead_step
            eye.poses.append(('warp', frame, slice_index, options))
    elif key == 'warp_random':
        frame, first, last, largest, seed = (int(word) for word in rest[0:5])
        lead_low, lead_high = int(rest[5]), int(rest[6])
        rng = np.random.default_rng(seed)
        for slice_index in range(first, last + 1):
            options = parse_warp_options([])
            options['shift'] = (float(rng.integers(-largest, largest + 1)),
                                float(rng.integers(-largest, largest + 1)))
            options['lead'] = int(rng.integers(lead_low, lead_high + 1))
            eye.poses.append(('warp', frame, slice_index, options))
    elif key == 'motion':
        # Steady head motion: roll and shift advance by a fixed step per
        # slice. Each slice may get extra commits jittered about its pose.
        # Commits of a slice are listed in time order (largest lead first),
        # because the CPU model commits them in list order.
        frame_first, frame_last = int(rest[0]), int(rest[1])
        options = parse_motion_options(rest[2:])
        rng = np.random.default_rng(options['seed'])
        slices = -(-case.display[2] // pa_ref.SLICE_LINES)
        step = 0
        for frame in range(frame_first, frame_last + 1):
            for slice_index in range(slices):
                shift = (options['shift'][0] + step * options['shift_step'][0],
                         options['shift'][1] + step * options['shift_step'][1])
                commits = []
                for extra in range(1 + options['jitter'][0]):
                    pose = parse_warp_options([])
                    pose['roll'] = options['roll'] + step * options['roll_step']
                    pose['scale'] = options['scale']
                    pose['persp'] = options['persp']
                    pose['shift'] = shift
                    if extra:
                        amplitude = options['jitter'][1]
                        pose['shift'] = (shift[0] + rng.uniform(-amplitude, amplitude),
                                         shift[1] + rng.uniform(-amplitude, amplitude))
                    if options['lead'] is not None:
                        pose['lead'] = int(rng.integers(options['lead'][0],
                                                        options['lead'][1] + 1))
                    commits.append(pose)
                if options['lead'] is not None:
                    commits.sort(key=lambda pose: -pose['lead'])
                    # The first pose is committed while the block is
                    # programmed, so that no frame starts from the reset pose
                    if step == 0:
                        commits[0]['lead'] = None
                for pose in commits:
                    eye.poses.append(('warp', frame, slice_index, pose))
                step += 1
    elif key in ('err_tiles', 'err_hdr'):
        eye.errors.append((key, int(rest[0]), int(rest[1]), rest[2], int(rest[3]), int(rest[4])))
    elif key == 'err_layer':
        layer, row, piece, read = (int(word) for word in rest[0:4])
        beat = None if rest[4] == 'all' else int(rest[4])
        eye.layer_errors.append((layer, row, piece, read, beat, rest[5], int(rest[6]),
                                 int(rest[7])))
    else:
        raise CaseError('unknown key %r' % key)


# ------------------------------------------------------------------------------
# Content
# ------------------------------------------------------------------------------

def source_image(eye, width, height, content_directory, rng):
    if eye.content.startswith('flat'):
        _, red, green, blue = eye.content.split(':')
        image = np.zeros((height, width, 3), dtype=np.int64)
        image[...] = (int(red), int(green), int(blue))
    elif eye.content == 'synthetic':
        y, x = np.mgrid[0:height, 0:width]
        image = np.stack([(x * 3) % 1024, (y * 5) % 1024, ((x + y) * 2) % 1024], axis=-1)
    else:
        image = pa_content.load_content(content_directory, eye.content, width, height)
    image = image.copy()
    for tile_x, tile_y, kind, arguments in eye.patches:
        rows = slice(8 * tile_y, 8 * tile_y + 8)
        columns = slice(8 * tile_x, 8 * tile_x + 8)
        if kind == 'noise':
            image[rows, columns] = rng.integers(0, 1024, (8, 8, 3))
        elif kind == 'flat':
            image[rows, columns] = [int(value, 0) for value in arguments[:3]]
        elif kind == 'split':
            image[rows, columns, 0] = int(rng.integers(0, 1024))
            image[rows, columns, 1] = int(rng.integers(0, 1020)) + rng.integers(0, 4, (8, 8))
            image[rows, columns, 2] = rng.integers(0, 1024, (8, 8))
        else:
            raise CaseError('unknown patch %r' % kind)
    return image


def build_mesh(eye, output_width, lines, rng):
    mesh = np.zeros((pa_ref.MESH_VERTICES, pa_ref.MESH_VERTICES, 6), dtype=np.int64)
    if eye.mesh is None:
        return mesh
    kind = eye.mesh[0]
    cell_width = output_width // 64
    cell_height = lines // 64
    row, column = np.mgrid[0:pa_ref.MESH_VERTICES, 0:pa_ref.MESH_VERTICES]
    if kind == 'lens':
        strength, chroma = float(eye.mesh[1]), float(eye.mesh[2])
        center_x, center_y = output_width / 2.0, lines / 2.0
        dx = column * cell_width - center_x
        dy = row * cell_height - center_y
        radius = (dx / center_x) ** 2 + (dy / center_y) ** 2
        for channel in range(3):
            gain = strength * (1.0 + chroma * (channel - 1))
            mesh[..., 2 * channel] = np.rint(64 * gain * radius * dx)
            mesh[..., 2 * channel + 1] = np.rint(64 * gain * radius * dy)
    elif kind == 'random':
        amplitude = int(eye.mesh[1])
        mesh[...] = rng.integers(-amplitude, amplitude + 1, mesh.shape)
    else:
        raise CaseError('unknown mesh kind %r' % kind)
    return np.clip(mesh, -32768, 32767)


def layer_rows(layer_index, quads, lines):
    y, x = np.mgrid[0:lines, 0:4 * quads]
    red = (x * 7 + 64 * layer_index) % 1024
    green = (y * 5) % 1024
    blue = ((x + y) * 3) % 1024
    alpha = np.choose((x // 8 + y // 8) % 4, [0, 512, 1023, (x * 13) % 1024])
    scale = alpha.astype(np.int64)
    pixels = ((red * scale) >> 10) | (((green * scale) >> 10) << 16) | \
             (((blue * scale) >> 10) << 32) | (alpha << 48)
    return pixels.astype('<u8')


# ------------------------------------------------------------------------------
# Case build
# ------------------------------------------------------------------------------

def align(value, boundary):
    return -(-value // boundary) * boundary


def layer_error_range(geometry, error, output_width, lines):
    """Byte range of one read, or one beat of it, of a visible layer row."""
    layer, row, piece, read, beat = error[:5]
    if layer not in geometry:
        raise CaseError('err_layer names layer %d, which the eye does not enable' % layer)
    base, stride, settings = geometry[layer]
    quads, rows = pa_ref.visible_layer(settings, output_width, lines)
    if not 0 <= row < rows:
        raise CaseError('err_layer row %d of layer %d is not visible' % (row, layer))
    address = base + row * stride
    reads = [burst for burst in pa_ref.layer_bursts(address, quads)
             if burst[0] // pa_ref.LAYER_PIECE_QUADS == piece]
    try:
        first_quad, beats = reads[read]
        first_beat, last_beat = (0, beats - 1) if beat is None else (beat % beats, beat % beats)
        if beat is not None and not -beats <= beat < beats:
            raise IndexError
    except IndexError:
        raise CaseError('err_layer read %d beat %s of piece %d of layer %d row %d does not exist'
                        % (read, beat, piece, layer, row))
    low = address + pa_ref.WORD_BYTES * (first_quad + first_beat)
    high = address + pa_ref.WORD_BYTES * (first_quad + last_beat + 1)
    return low, high


def build_eye(case, eye, content_directory, rng):
    width, height = case.source
    hact, _, vact, _, _ = case.display
    output_width = 4 * hact
    memory = pa_ref.Memory()

    image = source_image(eye, width, height, content_directory, rng)
    encodings = dict(eye.codes)
    default = eye.encoding
    if eye.encoding == 'mix':
        default = 'auto'
        choose = rng.random((height // 8, width // 8)) < eye.raw_share
        for tile_y, tile_x in zip(*np.nonzero(choose)):
            encodings.setdefault((int(tile_x), int(tile_y)), 'raw')
    header_area, slots, headers = pa_ref.encode_eye_buffer(
        image, encodings, default, seed=int(rng.integers(0, 1 << 31)))

    # 'place E high H' moves the whole memory of the eye to address bits
    # 39:32 = H, and the testbench memory answers only there
    window = eye.placement.get('high', 0) << 32
    hdr_base = eye.placement.get('hdr', window + 0x1000)
    mesh_base = eye.placement.get('mesh', align(hdr_base + len(header_area), 0x1000))
    layer_base = eye.placement.get('layer', align(mesh_base + 65 * pa_ref.MESH_ROW_BYTES, 0x1000))
    layer_stride = 32 * (hact + 1)
    layer_area = layer_stride * vact
    # A layer with its own stride gets an area that holds its rows at that
    # stride, and every layer of the eye then gets an area of that size
    for _, _, line, quads, lines, _, stride in eye.layers:
        if stride is not None:
            rows = max(0, min(lines, vact - line))
            layer_area = max(layer_area, align(max(stride, 32 * quads) * rows + 32 * quads, 0x1000))
    layer_end = layer_base + pa_ref.LAYER_COUNT * layer_area if eye.layers else layer_base
    eb_base = eye.placement.get('eb', align(layer_end, 0x100000))

    memory.write(hdr_base, header_area)
    memory.write(eb_base, slots.ravel())
    mesh = build_mesh(eye, output_width, vact, rng)
    memory.write(mesh_base, np.frombuffer(pa_ref.mesh_bytes(mesh), dtype=np.uint8))

    registers = {
        'EB_BASE_LO': eb_base & 0xFFFFFF00, 'EB_BASE_HI': eb_base >> 32,
        'HDR_BASE_LO': hdr_base & 0xFFFFFFE0, 'HDR_BASE_HI': hdr_base >> 32,
        'SRC_SIZE': width | (height << 16),
        'BORDER_MODE': eye.border_mode, 'BORDER_COLOR': eye.border_color,
        'FALLBACK_COLOR': eye.fallback_color,
        'MESH_BASE_LO': mesh_base & 0xFFFFFFE0, 'MESH_BASE_HI': mesh_base >> 32,
        'MESH_CTRL': eye.mesh_enable | ((output_width // 64) << 8) | ((vact // 64) << 16),
        'DITHER': eye.dither,
    }
    for name in pa_ref.SHADOW_REGISTERS:
        registers.setdefault(name, 0)
    registers['PREFETCH'] = DEFAULT_PREFETCH
    geometry = {}
    for layer_index, quad_x, line, quads, lines, _, stride in eye.layers:
        base = layer_base + (layer_index - 1) * layer_area
        stride = layer_stride if stride is None else stride
        geometry[layer_index] = (base, stride, {
            'quad_x': quad_x, 'line': line, 'quads': quads, 'lines': lines})
        prefix = 'LAYER%d_' % layer_index
        registers.update({
            prefix + 'CTRL': 1, prefix + 'BASE_LO': base & 0xFFFFFFE0,
            prefix + 'BASE_HI': base >> 32, prefix + 'STRIDE': stride,
            prefix + 'POS': quad_x | (line << 16), prefix + 'SIZE': quads | (lines << 16)})
        # Rows below the active area are never read, and the area of a layer
        # holds only as many rows as the window has lines
        pixels = layer_rows(layer_index, quads, lines)
        for row in range(min(lines, max(0, vact - line))):
            memory.write(base + row * stride,
                         np.frombuffer(pixels[row].tobytes(), dtype=np.uint8))
    registers.update(eye.registers)

    lines = []
    tiles_per_row = width // 8
    for kind, first, last, response, first_frame, last_frame in eye.errors:
        if kind == 'err_tiles':
            low = eb_base + pa_ref.SLOT_BYTES * first
            high = eb_base + pa_ref.SLOT_BYTES * (last + 1)
        else:
            low = hdr_base + pa_ref.SECTOR_BYTES * first
            high = hdr_base + pa_ref.SECTOR_BYTES * (last + 1)
        lines.append('err %d %x %x %s %d %d' % (eye.eye, low, high, response,
                                                first_frame, last_frame))
    for error in eye.layer_errors:
        low, high = layer_error_range(geometry, error, output_width, vact)
        response, first_frame, last_frame = error[5:]
        lines.append('err %d %x %x %s %d %d' % (eye.eye, low, high, response,
                                                first_frame, last_frame))
    if window:
        lines.append('axi %d high %d' % (eye.eye, window >> 32))

    raw_tags = [int(line.split()[13]) for line in case.lines
                if line.startswith('pose ') and int(line.split()[1]) == eye.eye]
    tag = max(raw_tags, default=0) + 1
    for _, frame, slice_index, options in eye.poses:
        matrix = pa_ref.pose_matrix(options['roll'], options['scale'], options['shift'],
                                    options['persp'], (output_width, vact), (width, height))
        pose = pa_ref.pose_from_matrix(matrix)
        lines.append('pose %d %d %d %s %d' % (eye.eye, frame, slice_index,
                                              ' '.join(str(value) for value in pose), tag))
        if options['lead'] is not None:
            lines.append('commit_lead %d %d %d %d %d' % (eye.eye, frame, slice_index,
                                                         options['lead'], tag))
        tag += 1

    _, failed = pa_ref.decode_eye_buffer(memory, eb_base, hdr_base, width, height)
    statistics = pa_ref.mode_counts(headers, failed)
    statistics['tiles_per_row'] = tiles_per_row
    return memory, registers, lines, statistics, window


def build_case(description_path, output_directory, content_directory=DEFAULT_CONTENT):
    case = parse_description(description_path)
    os.makedirs(output_directory, exist_ok=True)
    rng = np.random.default_rng(case.seed)
    text = ['# case %s' % case.name,
            'disp %d %d %d %d %d' % case.display]
    frames_lines = [line for line in case.lines if line.startswith('frames ')]
    text.extend(frames_lines)
    summary = []
    for eye in case.eyes:
        memory, registers, lines, statistics, window = build_eye(case, eye, content_directory,
                                                                rng)
        memory.write_hex(os.path.join(output_directory, 'mem_eye%d.hex' % eye.eye), base=window)
        text.append('eye %d en %d' % (eye.eye, case.enables.get(eye.eye, 1)))
        for name in pa_ref.SHADOW_REGISTERS + EXTRA_REGISTERS:
            text.append('eye %d reg %s %08x' % (eye.eye, name, registers[name]))
        text.extend(lines)
        summary.append('eye %d: %s content, %d const, %d residual, %d raw, %d error tiles' % (
            eye.eye, eye.content, statistics['const'], statistics['residual'],
            statistics['raw'], statistics['error']))
    text.extend(line for line in case.lines if not line.startswith('frames '))
    with open(os.path.join(output_directory, 'case.txt'), 'w') as handle:
        handle.write('\n'.join(text) + '\n')
    return summary


def main(argv=None):
    parser = argparse.ArgumentParser(description='build a test case directory')
    parser.add_argument('case_file')
    parser.add_argument('outdir')
    parser.add_argument('--content', default=DEFAULT_CONTENT,
                        help='content directory (generated there when missing)')
    arguments = parser.parse_args(argv)
    try:
        summary = build_case(arguments.case_file, arguments.outdir, arguments.content)
    except (CaseError, pa_content.ContentError, pa_ref.TileError) as error:
        print('case: FAILED %s' % error, file=sys.stderr)
        return 1
    for line in summary:
        print('case: %s' % line)
    print('case: wrote %s' % arguments.outdir)
    return 0


if __name__ == '__main__':
    sys.exit(main())
