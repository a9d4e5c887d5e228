#!/usr/bin/python3
# ==============================================================================
# gen_random_case.py : constrained-random top-level case generator
# ==============================================================================

import argparse
import math
import os
import random
import sys

REPOSITORY = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

CORE_PERIOD_PS  = 3125
DISP_PERIOD_PS  = 4310
SLICE_LINES     = 32
BLANK_LINES     = 28
MEMORY_BYTES    = 48 << 20
LAYER_STRIDE_MAX = 0xFFE0

# Pose envelope: a pose that moves the source by more than 8 texels is
# committed at least 13.5 us and 4 line times before its latch
JUMP_LEAD_CLOCKS = 4400
LEAD_MARGIN_CLOCKS = 800

ROLL_LIMIT  = 10.0
SCALE_LOW   = 0.8
SCALE_HIGH  = 1.3
LENS_LIMIT  = 0.013
SEPARATION_LIMIT = 5.75
PERSPECTIVE_SPREAD = 0.04
PERSPECTIVE_SCALE_LOW = 0.8 / (1 - 2 * PERSPECTIVE_SPREAD)
PERSPECTIVE_SCALE_HIGH = 1.3 * (1 - 2 * PERSPECTIVE_SPREAD)
QUEUE_PIXELS = 2048

CONTENTS  = ('testsrc2', 'zoneplate', 'noise', 'synthetic', 'flat')
ENCODINGS = ('auto', 'raw', 'raw', 'residual', 'mix')
PATCH_CODES = ('auto', 'raw', 'const', 'residual', 'residual_w10', 'residual_pad')
ERROR_CODES = ('mode3', 'rsvd_bits', 'const_n2', 'raw_n7', 'residual_short', 'width11')
IRQ_MASKS = (0x00, 0x01, 0x06, 0x17, 0x40, 0x80, 0x3E, 0x7F, 0xC1)


# ------------------------------------------------------------------------------
# Display and timing
# ------------------------------------------------------------------------------

class Display:
    def __init__(self, hact, vact, latch_lead=None):
        self.hact = hact
        self.htot = -(-hact * 65 // 64)
        self.vact = vact
        self.vtot = vact + BLANK_LINES
        self.latch_lead = 2 * self.htot if latch_lead is None else latch_lead
        self.slices = -(-vact // SLICE_LINES)

    @property
    def width(self):
        return 4 * self.hact

    @property
    def layer_budget(self):
        return min(256, 64 * self.htot // 195)

    def line_clocks(self):
        return self.htot * DISP_PERIOD_PS / CORE_PERIOD_PS

    def latch_gap_clocks(self, slice_index):
        """Core clocks from the latch of the slice before to this one."""
        if slice_index > 0:
            lines = SLICE_LINES
        else:
            lines = self.vact - SLICE_LINES * (self.slices - 1) + BLANK_LINES
        return int(lines * self.line_clocks())

    def line(self):
        return 'disp      %d %d %d %d %d' % (self.hact, self.htot, self.vact, self.vtot,
                                           self.latch_lead)


def mesh_capable(display, lead):
    # Cells must be exactly 1/64 of the window, at least 8 pixels wide, and
    # tall enough that the walk keeps its lead over the resident cell rows
    if display.width % 64 or display.width // 64 < 8 or display.vact % 64:
        return False
    return display.vact // 64 >= lead + 3


# ------------------------------------------------------------------------------
# Poses
# ------------------------------------------------------------------------------

def perspective(rng, display):
    # W stays within 1 +- 2 PERSPECTIVE_SPREAD over the window, so with the
    # narrowed scale range the local scale stays within 0.8 to 1.3
    limit = PERSPECTIVE_SPREAD / (max(display.width, display.vact) / 2.0)
    return ['persp', '%.8f' % rng.uniform(-limit, limit), '%.8f' % rng.uniform(-limit, limit)]


def pose_words(rng, source, display):
    tilted = rng.random() < 0.35
    low, high = (PERSPECTIVE_SCALE_LOW, PERSPECTIVE_SCALE_HIGH) if tilted else (SCALE_LOW,
                                                                                SCALE_HIGH)
    roll = rng.uniform(-ROLL_LIMIT, ROLL_LIMIT)
    scale = rng.uniform(low, high)
    if rng.random() < 0.2:
        roll = rng.choice((-ROLL_LIMIT, 0.0, ROLL_LIMIT))
        scale = rng.choice((low, 1.0, high))
    reach = max(8, min(source) // 4)
    words = ['roll', '%.3f' % roll, 'scale', '%.4f' % scale]
    if rng.random() < 0.7:
        words += ['shift', '%.2f' % rng.uniform(-reach, reach), '%.2f' % rng.uniform(-reach, reach)]
    if tilted:
        words += perspective(rng, display)
    return words


def jump_lead(rng, display, slice_index):
    gap = display.latch_gap_clocks(slice_index)
    if gap - LEAD_MARGIN_CLOCKS <= JUMP_LEAD_CLOCKS:
        return None
    return rng.randint(JUMP_LEAD_CLOCKS, gap - LEAD_MARGIN_CLOCKS)


def poses_for_eye(rng, eye, style, display, source, frames):
    lines = []
    notes = []
    if style == 'static':
        words = pose_words(rng, source, display)
        lines.append('warp      %d 0 0 %s' % (eye, ' '.join(words)))
        notes.append('static pose')
    elif style == 'jumps':
        words = pose_words(rng, source, display)
        lines.append('warp      %d 0 0 %s' % (eye, ' '.join(words)))
        points = set()
        for _ in range(rng.randint(1, 2 + 2 * frames)):
            frame = rng.randrange(frames)
            slice_index = rng.randrange(display.slices)
            if (frame, slice_index) != (0, 0):
                points.add((frame, slice_index))
        placed = 0
        for frame, slice_index in sorted(points):
            lead = jump_lead(rng, display, slice_index)
            if lead is None:
                continue
            words = pose_words(rng, source, display)
            lines.append('warp      %d %d %d %s lead %d' % (eye, frame, slice_index,
                                                         ' '.join(words), lead))
            placed += 1
        notes.append('pose jumps at %d slices, committed 13.75 us or more ahead' % placed)
    elif style == 'motion':
        steps = frames * display.slices
        roll_step = rng.uniform(-0.05, 0.05)
        roll = rng.uniform(-ROLL_LIMIT, ROLL_LIMIT)
        end = roll + steps * roll_step
        if abs(end) > ROLL_LIMIT:
            roll = math.copysign(ROLL_LIMIT, end) - steps * roll_step
            roll = max(-ROLL_LIMIT, min(ROLL_LIMIT, roll))
            if abs(roll + steps * roll_step) > ROLL_LIMIT:
                roll_step = 0.0
        tilted = rng.random() < 0.3
        if tilted:
            scale = rng.uniform(PERSPECTIVE_SCALE_LOW, PERSPECTIVE_SCALE_HIGH)
        else:
            scale = rng.uniform(SCALE_LOW, SCALE_HIGH)
        words = ['roll', '%.3f' % roll, 'scale', '%.4f' % scale,
                 'roll_step', '%.4f' % roll_step,
                 'shift_step', '%.2f' % rng.uniform(-1.5, 1.5), '%.2f' % rng.uniform(-1.5, 1.5)]
        if tilted:
            words += perspective(rng, display)
        gap = display.latch_gap_clocks(1)
        if rng.random() < 0.8:
            low = -rng.randint(0, gap // 8)
            high = rng.randint(max(low + 1, 0), gap // 2)
            words += ['lead', str(low), str(high)]
        if rng.random() < 0.6:
            words += ['jitter', str(rng.randint(1, 2)), '%.2f' % rng.uniform(0.2, 2.0)]
        words += ['seed', str(rng.randint(1, 9999))]
        lines.append('motion    %d 0 %d %s' % (eye, frames - 1, ' '.join(words)))
        notes.append('steady head motion, one or more commits per slice')
    else:
        # Integer shifts within 3 texels of the identity, so any two poses
        # lie within the 8-texel bound and the commits may meet the latch
        lines.append('warp      %d 0 0 shift %d %d' % (eye, rng.randint(-3, 3),
                                                       rng.randint(-3, 3)))
        gap = display.latch_gap_clocks(1)
        for frame in range(frames):
            first = 1 if frame == 0 else 0
            last = display.slices - 1
            if first > last:
                continue
            if rng.random() < 0.5:
                start = rng.randint(-8, 8)
                step = rng.choice((-1, 1, 2))
                stop = start + step * (last - first)
                if max(start, stop) > gap // 2 or min(start, stop) < -gap // 8:
                    step = 0
                lines.append('warp_sweep %d %d %d %d 3 %d %d' % (eye, frame, first, last,
                                                                 start, step))
            else:
                low = -rng.randint(0, min(552, gap // 8))
                high = rng.randint(0, min(1656, gap // 2))
                lines.append('warp_random %d %d %d %d 2 %d %d %d' % (
                    eye, frame, first, last, rng.randint(1, 9999), low, high))
        notes.append('integer shift poses swept across the latch')
    return lines, notes


# ------------------------------------------------------------------------------
# Layers
# ------------------------------------------------------------------------------

def visible(layer, display):
    quad_x, line, quads, rows = layer['quad_x'], layer['line'], layer['quads'], layer['rows']
    if not layer['enabled'] or quads == 0 or rows == 0:
        return 0, 0
    return (max(0, min(quads, display.hact - quad_x)), max(0, min(rows, display.vact - line)))


def line_load(layers, display, skip=None):
    load = [0] * display.vact
    for index, layer in layers.items():
        if index == skip:
            continue
        quads, rows = visible(layer, display)
        for line in range(layer['line'], layer['line'] + rows):
            load[line] += quads
    return load


def fits_budget(layers, display):
    return max(line_load(layers, display) or [0]) <= display.layer_budget


def layer_area(layer, display):
    rows = max(0, min(layer['rows'], display.vact - layer['line']))
    stride = layer['stride'] if layer['stride'] is not None else 32 * (display.hact + 1)
    size = max(stride, 32 * layer['quads']) * rows + 32 * layer['quads']
    return -(-size // 4096) * 4096


def make_layers(rng, display, source):
    layers = {}
    budget = display.layer_budget
    for index in (1, 2, 3):
        if rng.random() < 0.45:
            continue
        kind = rng.random()
        if kind < 0.3:
            quads = rng.randint(1, 8)
        elif kind < 0.8:
            quads = rng.randint(1, max(1, budget // 2))
        else:
            quads = rng.randint(1, budget)
        quad_x = rng.randint(0, max(0, display.hact - 1))
        if rng.random() < 0.15:
            quad_x = rng.randint(max(0, display.hact - max(1, quads // 2)), display.hact - 1)
        elif rng.random() < 0.04:
            quad_x = display.hact + rng.randint(0, 4)
        line = rng.randint(0, display.vact - 1)
        rows = rng.randint(1, display.vact)
        if rng.random() < 0.1:
            line = 0
            rows = display.vact
        layer = {'quad_x': quad_x, 'line': line, 'quads': quads, 'rows': rows,
                 'enabled': True, 'stride': None}

        # Shrink the row until every line holds at most the budget
        load = line_load(layers, display)
        _, visible_rows = visible(layer, display)
        busiest = max(load[line:line + visible_rows] or [0])
        room = budget - busiest
        if room < 1:
            continue
        visible_quads, _ = visible(layer, display)
        if visible_quads > room:
            layer['quads'] = room + (quads - visible_quads)
        if layer['quads'] < 1:
            continue

        choice = rng.random()
        if choice < 0.3:
            layer['stride'] = 32 * layer['quads']
        elif choice < 0.4:
            layer['stride'] = 0
        elif choice < 0.55:
            layer['stride'] = 32 * rng.randint(1, max(1, layer['quads']))
        elif choice < 0.7:
            layer['stride'] = 32 * rng.randint(layer['quads'], LAYER_STRIDE_MAX // 32)
        layers[index] = layer
        if not fits_budget(layers, display):
            del layers[index]

    # Bound the three layer areas, which the case builder makes equal
    source_bytes = source[0] * source[1] * 4
    while layers:
        area = max(layer_area(layer, display) for layer in layers.values())
        if 3 * area + source_bytes + (4 << 20) <= MEMORY_BYTES:
            break
        widest = max(layers, key=lambda index: layer_area(layers[index], display))
        layers[widest]['stride'] = None
        if 3 * layer_area(layers[widest], display) + source_bytes + (4 << 20) > MEMORY_BYTES:
            del layers[widest]
    return layers


def layer_registers(layer):
    return {'POS': layer['quad_x'] | (layer['line'] << 16),
            'SIZE': layer['quads'] | (layer['rows'] << 16),
            'CTRL': 1 if layer['enabled'] else 0}


def shadow_layer_change(rng, layers, written, display):
    """One change to the layer set that stays within the written rows and the budget."""
    if not layers:
        return None
    index = rng.choice(sorted(layers))
    trial = {key: dict(value) for key, value in layers.items()}
    layer = trial[index]
    action = rng.random()
    if action < 0.3:
        layer['enabled'] = not layer['enabled']
    else:
        quads, rows = written[index]
        layer['quads'] = rng.randint(0 if rng.random() < 0.05 else 1, quads)
        layer['rows'] = rng.randint(1, max(1, rows))
        layer['quad_x'] = rng.randint(0, display.hact - 1)
        layer['line'] = rng.randint(0, display.vact - 1)
        layer['enabled'] = True
    if not fits_budget(trial, display):
        return None
    return index, trial


# ------------------------------------------------------------------------------
# Case
# ------------------------------------------------------------------------------

def choose_size(rng):
    # A frame of 768 x 768 takes about two minutes of simulation, so the
    # window and frame count keep the case within the quads of one such frame
    while True:
        hact = rng.choice((48, 64, 96, 128, 128, 160, 192, 192, 256))
        vact = rng.choice((64, 96, 128, 160, 192, 256, 256, 320, 384, 448, 512, 640, 768))
        if rng.random() < 0.15:
            vact = rng.randint(32, 768)
        frames = rng.choice((1, 2, 2, 3, 3, 4))
        if hact * vact * frames <= 192 * 768 and hact * vact >= 64 * 128:
            return hact, vact, frames


def prefetch_range(display):
    low = max(4, -(-QUEUE_PIXELS // display.width))
    return low, 15


def generate(seed, name):
    rng = random.Random(seed)
    out = []
    summary = []

    hact, vact, frames = choose_size(rng)
    short_latch = rng.random() < 0.06
    display = Display(hact, vact)
    if short_latch:
        display.latch_lead = rng.randint(1, 2 * display.htot - 1)
    restart = None
    if 2 <= frames <= 3 and rng.random() < 0.2:
        restart_frame = rng.randrange(frames - 1)
        # A restart comes at least 300 display clocks after the frame start
        restart_line = rng.randint(-BLANK_LINES + 2 + -(-300 // display.htot), vact - 1)
        restart = (restart_frame, restart_line, rng.choice((1, 50, 400, 3000, 12000)))
        frames += 1

    width = 8 * rng.randint(8, 128)
    height = 8 * rng.randint(8, 128)
    if rng.random() < 0.4:
        width, height = 4 * hact, vact
        width -= width % 8
        height = max(8, height - height % 8)
    source = (width, height)

    out.append('source    %d %d' % source)
    out.append(display.line())
    out.append('frames    %d' % frames)
    out.append('seed      %d' % max(1, seed))
    summary.append('window %d x %d, HTOT %d, VTOT %d, LATCH_LEAD %d, source %d x %d, %d frames'
                   % (display.width, vact, display.htot, display.vtot, display.latch_lead,
                      width, height, frames))
    if short_latch:
        summary.append('LATCH_LEAD below two lines has no envelope, frames exact or underflow')

    eye_lines = {0: [], 1: []}
    expects = {0: {}, 1: {}}
    toggled = {0: None, 1: None}
    enabled = {0: True, 1: True}
    if rng.random() < 0.05:
        enabled[rng.randrange(2)] = False

    for eye in (0, 1):
        lines = eye_lines[eye]
        unspecified = short_latch
        if not enabled[eye]:
            lines.append('eye       %d en 0' % eye)
            summary.append('eye %d disabled' % eye)
            continue

        # Content and tiles
        content = rng.choice(CONTENTS)
        if content == 'flat':
            content = 'flat:%d:%d:%d' % (rng.randrange(1024), rng.randrange(1024),
                                         rng.randrange(1024))
        lines.append('content   %d %s' % (eye, content))
        encoding = rng.choice(ENCODINGS)
        if encoding == 'mix':
            lines.append('encoding  %d mix %.2f' % (eye, rng.uniform(0.1, 0.9)))
        else:
            lines.append('encoding  %d %s' % (eye, encoding))
        tiles_x, tiles_y = width // 8, height // 8
        for _ in range(rng.randint(0, 4)):
            tile = (rng.randrange(tiles_x), rng.randrange(tiles_y))
            patch = rng.choice(('noise', 'flat', 'split'))
            if patch == 'flat':
                lines.append('patch     %d %d %d flat %d %d %d' % (
                    eye, tile[0], tile[1], rng.randrange(1024), rng.randrange(1024),
                    rng.randrange(1024)))
            else:
                lines.append('patch     %d %d %d %s' % (eye, tile[0], tile[1], patch))
            if rng.random() < 0.5:
                lines.append('code      %d %d %d %s' % (eye, tile[0], tile[1],
                                                         rng.choice(PATCH_CODES)))
        header_errors = rng.random() < 0.1
        if header_errors:
            for _ in range(rng.randint(1, 3)):
                lines.append('code      %d %d %d %s' % (eye, rng.randrange(tiles_x),
                                                         rng.randrange(tiles_y),
                                                         rng.choice(ERROR_CODES)))

        # Filter, fallback and dither
        if rng.random() < 0.4:
            lines.append('border    %d color %d %d %d' % (eye, rng.randrange(1024),
                                                          rng.randrange(1024),
                                                          rng.randrange(1024)))
        lines.append('fallback  %d %d %d %d' % (eye, rng.randrange(1024), rng.randrange(1024),
                                                rng.randrange(1024)))
        dither = rng.randrange(4)
        if dither:
            lines.append('dither    %d %d' % (eye, dither))

        # Prefetch lead and mesh
        low, high = prefetch_range(display)
        lead = rng.randint(low, min(high, low + 6))
        if rng.random() < 0.06:
            lead = rng.randint(0, 3)
            unspecified = True
            summary.append('eye %d PREFETCH.LEAD %d is below the envelope, frames exact or '
                           'underflow' % (eye, lead))
        mesh = None
        if mesh_capable(display, max(lead, 4)) and rng.random() < 0.5:
            if rng.random() < 0.75:
                strength = rng.uniform(-LENS_LIMIT, LENS_LIMIT)
                spread_limit = SEPARATION_LIMIT / max(1e-9, abs(strength) * vact)
                spread = rng.uniform(0.0, min(0.25, spread_limit))
                mesh = 'lens %.4f %.4f' % (strength, spread)
            else:
                mesh = 'random %d' % rng.randint(1, 64)
            if rng.random() < 0.15:
                mesh += ' disabled'
            lines.append('mesh      %d %s' % (eye, mesh))
        if lead != 4:
            lines.append('eye       %d reg PREFETCH %x' % (eye, lead))

        # Poses
        if restart is not None:
            style = 'static'
        else:
            style = rng.choice(('static', 'jumps', 'motion', 'motion', 'sweep'))
        pose_lines, notes = poses_for_eye(rng, eye, style, display, source,
                                          frames if restart is None else 1)
        lines.extend(pose_lines)

        # Layers
        layers = make_layers(rng, display, source)
        written = {}
        for index, layer in sorted(layers.items()):
            stride = '' if layer['stride'] is None else ' stride %d' % layer['stride']
            lines.append('layer     %d %d %d %d %d %d 0%s' % (
                eye, index, layer['quad_x'], layer['line'], layer['quads'], layer['rows'],
                stride))
            written[index] = (layer['quads'], max(0, min(layer['rows'], vact - layer['line'])))
        if layers and rng.random() < 0.2:
            index = rng.choice(sorted(layers))
            quads, rows = visible(layers[index], display)
            if quads and rows:
                frame = rng.randrange(frames)
                lines.append('err_layer %d %d %d 0 %d all %s %d %d' % (
                    eye, index, rng.randrange(rows), rng.choice((0, -1)),
                    rng.choice(('slverr', 'decerr')), frame, frame))

        # Memory errors on tiles and headers
        if rng.random() < 0.15:
            frame = rng.randrange(frames)
            first = rng.randrange(tiles_x * tiles_y)
            lines.append('err_tiles %d %d %d %s %d %d' % (
                eye, first, min(tiles_x * tiles_y - 1, first + rng.randint(0, 40)),
                rng.choice(('slverr', 'decerr')), frame, frame))
        if rng.random() < 0.1:
            frame = rng.randrange(frames)
            sectors = -(-tiles_x // 8) * -(-tiles_y // 4)
            first = rng.randrange(sectors)
            lines.append('err_hdr   %d %d %d %s %d %d' % (
                eye, first, min(sectors - 1, first + rng.randint(0, 2)),
                rng.choice(('slverr', 'decerr')), frame, frame))

        # Shadow set changes for later frames
        active = {index: dict(layer) for index, layer in layers.items()}
        for frame in range(1, frames):
            if restart is not None or rng.random() < 0.5:
                continue
            writes = []
            for _ in range(rng.randint(1, 3)):
                what = rng.random()
                if what < 0.35 and active:
                    change = shadow_layer_change(rng, active, written, display)
                    if change is None:
                        continue
                    index, active = change
                    for field, value in layer_registers(active[index]).items():
                        writes.append(('LAYER%d_%s' % (index, field), value))
                elif what < 0.5:
                    writes.append(('DITHER', rng.randrange(4)))
                elif what < 0.6:
                    writes.append(('BORDER_MODE', rng.randrange(2)))
                elif what < 0.7:
                    writes.append(('BORDER_COLOR', rng.randrange(1 << 30)))
                elif what < 0.8:
                    writes.append(('FALLBACK_COLOR', rng.randrange(1 << 30)))
                elif what < 0.9 and not unspecified:
                    top = min(high, display.vact // 64 - 3) if mesh else high
                    writes.append(('PREFETCH', rng.randint(low, max(low, top))))
                elif mesh is not None and mesh_capable(display, max(lead, 4)):
                    writes.append(('MESH_CTRL', rng.randrange(2) | ((display.width // 64) << 8) |
                                   ((vact // 64) << 16)))
            seen = set()
            for register, value in reversed(writes):
                if register in seen:
                    continue
                seen.add(register)
                lines.append('shadow    %d %d %s %08x' % (eye, frame, register, value))
            if writes:
                lines.append('commit_swap %d %d %d' % (eye, frame, rng.choice(
                    (1000, 1000, 200, 40, 3, 2, 1, 0, -1, -2, -3, -40))))

        # AXI profile
        latency_low = rng.randint(150, 700)
        latency_high = rng.randint(max(latency_low, 400), 1000)
        lines.append('axi       %d latency %d %d' % (eye, latency_low, latency_high))
        if rng.random() < 0.1:
            lines.append('axi       %d reorder 0' % eye)
        if rng.random() < 0.3:
            lines.append('axi       %d interleave 0' % eye)
        if rng.random() < 0.25:
            lines.append('axi       %d exokay %d' % (eye, rng.choice((75, 100, 90, 100))))
        if rng.random() < 0.08:
            lines.append('place     %d high %d' % (eye, rng.randint(1, 255)))

        # Interrupt enables
        for _ in range(rng.randint(0, 2)):
            lines.append('irq       %d %d %d %08x' % (eye, rng.randrange(frames),
                                                      rng.randint(-(BLANK_LINES - 4), vact - 1),
                                                      rng.choice(IRQ_MASKS)))

        # Eye toggle within a frame, enabled again before the next one
        if restart is None and frames >= 2 and rng.random() < 0.2:
            frame = rng.randrange(frames)
            tail_lines = -(-640 // hact) + 2
            toggle_line = rng.randint(-(BLANK_LINES - 4), max(-(BLANK_LINES - 4),
                                                            vact - tail_lines))
            lines.append('toggle    %d %d %d %d' % (eye, frame, toggle_line,
                                                    rng.choice((1, 20, 200, 1000))))
            toggled[eye] = frame

        for frame in range(frames):
            if restart is not None and frame == restart[0]:
                expects[eye][frame] = 'aborted'
            elif toggled[eye] == frame:
                expects[eye][frame] = 'underflow'
            else:
                expects[eye][frame] = 'exact_or_underflow' if unspecified else 'exact'
        summary.append('eye %d: %s, %s, %s, lead %d, %s, %d layers%s' % (
            eye, content.split(':')[0], encoding, mesh or 'no mesh', lead, notes[0],
            len(layers), ', toggle' if toggled[eye] is not None else ''))

    if restart is not None:
        summary.append('DISP_EN cleared in frame %d line %d for %d core clocks' % restart)

    text = ['# ' + '=' * 78,
            '# %s.case : generated constrained-random top-level case' % name,
            '# ' + '=' * 78,
            '# Generated by dv/top/gen_random_case.py --seed %d. Do not edit by hand,' % seed,
            '# run the generator again instead.']
    text += ['# ' + line for line in summary]
    text += out
    for eye in (0, 1):
        text.append('')
        text += eye_lines[eye]
    if restart is not None:
        text.append('')
        text.append('restart   %d %d %d' % restart)
    text.append('')
    for eye in (0, 1):
        for frame, kind in sorted(expects[eye].items()):
            text.append('expect    %d %d %s' % (eye, frame, kind))
    return '\n'.join(text) + '\n'


def main(argv=None):
    parser = argparse.ArgumentParser(description='write one constrained-random top-level case')
    parser.add_argument('--seed', type=int, required=True)
    parser.add_argument('--name', help='case name (default random_SEED)')
    parser.add_argument('--out', help='output file (default dv/tests/cases/NAME.case)')
    arguments = parser.parse_args(argv)
    name = arguments.name or 'random_%d' % arguments.seed
    path = arguments.out or os.path.join(REPOSITORY, 'dv', 'tests', 'cases', name + '.case')
    with open(path, 'w') as handle:
        handle.write(generate(arguments.seed, name))
    print(path)
    return 0


if __name__ == '__main__':
    sys.exit(main())
