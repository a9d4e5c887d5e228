#!/usr/bin/python3
# ==============================================================================
# pa_compare.py : dumped frames against the reference model
# ==============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import pa_ref

AMBIGUOUS_SWAP_CLOCKS = 2
ACCURACY_SHARE        = 0.999
ACCURACY_MAX_ERROR    = 2
TILE_READ_IDS         = 48
LAYER_ID_BASE         = 57
UNUSED_IDS            = (61, 62)
DEFAULT_PREFETCH      = 4
LAYER_READS_IN_FLIGHT = 16
LAYER_PIECES_HELD     = 16
# The reduced build has the smaller layer FIFO, and the comparison is not told
# which build ran, so a layer counts as always ready only if it fits both.
LAYER_FIFO_QUADS      = 192


class CompareError(Exception):
    pass


# ------------------------------------------------------------------------------
# case.txt
# ------------------------------------------------------------------------------

class Case:
    def __init__(self, path):
        self.display = None
        self.frames = 0
        self.enable = {0: 1, 1: 1}
        self.registers = {0: {}, 1: {}}
        self.poses = {0: [], 1: []}
        self.errors = {0: [], 1: []}
        self.expects = []
        self.order_expects = set()
        self.resets = []
        self.shadow = {0: {}, 1: {}}
        self.swap_lead = {0: {}, 1: {}}
        self.amplify_limit = None
        self.lead_min = None
        self.address_high = {0: 0, 1: 0}
        with open(path) as handle:
            for number, raw in enumerate(handle, 1):
                words = raw.split('#')[0].split()
                if not words:
                    continue
                try:
                    self.parse(words)
                except (IndexError, ValueError) as error:
                    raise CompareError('%s:%d: %s' % (path, number, error))
        if self.display is None:
            raise CompareError('%s: no disp line' % path)

    def parse(self, words):
        key = words[0]
        if key == 'disp':
            self.display = tuple(int(word) for word in words[1:6])
        elif key == 'frames':
            self.frames = int(words[1])
        elif key == 'eye':
            eye = int(words[1])
            if words[2] == 'en':
                self.enable[eye] = int(words[3])
            elif words[2] == 'reg':
                self.registers[eye][words[3]] = int(words[4], 16)
        elif key == 'pose':
            eye, frame, slice_index = (int(word) for word in words[1:4])
            pose = tuple(int(word) for word in words[4:13])
            self.poses[eye].append((frame, slice_index, pose, int(words[13])))
        elif key == 'err':
            eye = int(words[1])
            self.errors[eye].append((int(words[2], 16), int(words[3], 16), words[4],
                                     int(words[5]), int(words[6])))
        elif key == 'reset':
            self.resets.append((words[1], int(words[2]), int(words[3])))
        elif key == 'expect':
            self.expects.append((int(words[1]), int(words[2]), words[3]))
            for option in words[4:]:
                if option != 'layer_order':
                    raise ValueError('unknown expect option %r' % option)
                self.order_expects.add((int(words[1]), int(words[2])))
        elif key == 'shadow':
            eye, frame = int(words[1]), int(words[2])
            self.shadow[eye].setdefault(frame, {})[words[3]] = int(words[4], 16)
        elif key == 'commit_swap':
            self.swap_lead[int(words[1])][int(words[2])] = int(words[3])
        elif key == 'amplify':
            self.amplify_limit = float(words[1])
        elif key == 'lead_min':
            self.lead_min = int(words[1])
        elif key == 'axi' and words[2] == 'high':
            self.address_high[int(words[1])] = int(words[3])

    @property
    def output_width(self):
        return 4 * self.display[0]

    @property
    def lines(self):
        return self.display[2]

    @property
    def slices(self):
        return -(-self.lines // pa_ref.SLICE_LINES)

    def core_reset_frames(self):
        return sorted(frame for domain, frame, _ in self.resets if domain == 'core')

    def register_candidates(self, eye, frame):
        """Active shadow sets that spec 6.2 allows for the frame."""
        initial = dict(self.registers[eye])
        active = dict(initial)
        pending = dict(initial)
        late = False
        resets = self.core_reset_frames()
        candidates = [active]
        for current in range(frame + 1):
            if any(reset == current - 1 for reset in resets):
                active, pending, late = dict(initial), dict(initial), False
            writes = self.shadow[eye].get(current, {})
            lead = self.swap_lead[eye].get(current, 1000 if writes else None)
            before = dict(pending)
            pending.update(writes)
            early = dict(pending) if lead is not None else None
            held = dict(before) if late else dict(active)
            if lead is None:
                candidates = [held]
                active = held
                late = False
            elif abs(lead) <= AMBIGUOUS_SWAP_CLOCKS:
                candidates = [early] if early == held else [early, held]
                active, late = early, False
            elif lead > 0:
                candidates = [early]
                active, late = early, False
            else:
                candidates = [held]
                active, late = held, True
        return candidates

    def error_ranges(self, eye, frame):
        return tuple((low, high) for low, high, _, first, last in self.errors[eye]
                     if first <= frame <= last)

    def allowed_tags(self, eye, frame, slice_index):
        """Tags the latch of the slice may hold, with their poses."""
        commits = sorted(self.poses[eye], key=lambda item: (item[0], item[1]))
        here = {tag: pose for f, s, pose, tag in commits if (f, s) == (frame, slice_index)}
        earlier = [(f, s, pose, tag) for f, s, pose, tag in commits if (f, s) < (frame, slice_index)]
        reset_points = [(reset_frame, line // pa_ref.SLICE_LINES)
                        for domain, reset_frame, line in self.resets if domain == 'core'
                        if (reset_frame, line // pa_ref.SLICE_LINES) <= (frame, slice_index)]
        allowed = dict(here)
        latest_reset = max(reset_points) if reset_points else None
        if earlier and (latest_reset is None or (earlier[-1][0], earlier[-1][1]) >= latest_reset):
            allowed[earlier[-1][3]] = earlier[-1][2]
        else:
            allowed[0] = pa_ref.IDENTITY_POSE
        return allowed


# ------------------------------------------------------------------------------
# Dumps
# ------------------------------------------------------------------------------

def read_slices(path):
    table = {}
    if os.path.exists(path):
        with open(path) as handle:
            for raw in handle:
                words = raw.split('#')[0].split()
                if len(words) >= 3:
                    table[(int(words[0]), int(words[1]))] = int(words[2], 0)
    return table


def read_bytes(path):
    table = {}
    if os.path.exists(path):
        with open(path) as handle:
            for raw in handle:
                words = raw.split('#')[0].split()
                if len(words) >= 3:
                    key = (int(words[0]), words[1])
                    table[key] = table.get(key, 0) + int(words[2], 0)
    return table


def read_counters(path):
    table = {}
    if os.path.exists(path):
        with open(path) as handle:
            for raw in handle:
                words = raw.split()
                if len(words) >= 3:
                    table[(int(words[0]), words[1])] = int(words[2])
    return table


def read_reads(path):
    """Accepted reads as an array of (frame, line, column, id, address, beats)."""
    rows = []
    if os.path.exists(path):
        with open(path) as handle:
            for raw in handle:
                words = raw.split()
                if len(words) >= 8 and words[7] == '1' and int(words[2]) > -100000:
                    rows.append([int(word) for word in words[1:7]])
    return np.array(rows, dtype=np.int64).reshape(-1, 6)


def read_frame(path, case):
    with open(path) as handle:
        lines = [line.strip() for line in handle if line.strip()]
    expected = case.lines * case.display[0]
    if len(lines) != expected:
        raise CompareError('%s has %d quads, expected %d' % (path, len(lines), expected))
    try:
        values = [int(line, 16) for line in lines]
    except ValueError:
        bad = next(index for index, line in enumerate(lines)
                   if not all(digit in '0123456789abcdefABCDEF' for digit in line))
        raise CompareError('%s quad %d is not hex: %r' % (path, bad, lines[bad]))
    pixels = np.zeros((len(lines), 4), dtype=np.int64)
    for k in range(4):
        pixels[:, k] = [(value >> (30 * k)) & 0x3FFFFFFF for value in values]
    pixels = pixels.reshape(case.lines, case.output_width)
    return np.stack([pixels & 0x3FF, (pixels >> 10) & 0x3FF, (pixels >> 20) & 0x3FF], axis=-1)


def count_quads(path):
    with open(path, 'rb') as handle:
        return sum(1 for line in handle if line.strip())


class MeshSource:
    """Mesh of a frame without the decoded eye buffer, for the footprint."""

    def __init__(self, memory, settings, error_ranges=()):
        self.mesh = None
        if settings.mesh_enable:
            self.mesh = pa_ref.read_mesh(memory, settings.mesh_base, error_ranges)


# ------------------------------------------------------------------------------
# Checks
# ------------------------------------------------------------------------------

def describe_mismatch(got, expected):
    difference = np.nonzero(np.any(got != expected, axis=-1))
    line, column = int(difference[0][0]), int(difference[1][0])
    return 'first at line %d quad %d pixel %d: got %s expected %s' % (
        line, column // 4, column % 4, got[line, column].tolist(),
        expected[line, column].tolist())


def check_exact(got, expected):
    wrong = int(np.count_nonzero(np.any(got != expected, axis=-1)))
    if wrong == 0:
        return True, 'bit-exact'
    return False, '%d pixels differ, %s' % (wrong, describe_mismatch(got, expected))


def check_underflow(got, expected, fallback):
    width = got.shape[1]
    got_quads = got.reshape(-1, 4, 3)
    expected_quads = expected.reshape(-1, 4, 3)
    matching = np.all(got_quads == expected_quads, axis=(1, 2))
    prefix = int(np.argmin(matching)) if not matching.all() else len(matching)
    if prefix == len(matching):
        return False, 'no underflow seen, frame matches the model'
    tail = got_quads[prefix:]
    fallback_quads = np.all(tail == pa_ref.color_to_rgb(fallback), axis=(1, 2))
    if not fallback_quads.all():
        first = prefix + int(np.argmin(fallback_quads))
        return False, 'exact for %d quads, then quad %d (line %d) is neither model nor fallback' % (
            prefix, first, first // (width // 4))
    return True, 'exact for %d quads (to line %d), fallback after' % (prefix, prefix // (width // 4))


def check_accuracy(got, expected):
    error = np.abs(got - expected)
    share = float(np.count_nonzero(error <= 1)) / error.size
    largest = int(error.max())
    passed = share >= ACCURACY_SHARE and largest <= ACCURACY_MAX_ERROR
    return passed, 'within 1 LSB %.4f %%, max error %d LSB' % (100.0 * share, largest)


# ------------------------------------------------------------------------------
# Footprint, amplification and lead
# ------------------------------------------------------------------------------

def tile_first_use(source, settings, poses, output_width, lines):
    """First output pixel (raster index) at which each tile is read, -1 if never.

    A tile is read when one of the four texels of the bilinear footprint of
    any channel of an in-range pixel lies in it, after the clamp. In border
    mode a texel outside the image reads no tile.
    """
    tile_rows, tiles_per_row = settings.height // 8, settings.width // 8
    pixels = output_width * lines
    first = np.full(tile_rows * tiles_per_row, -1, dtype=np.int64)
    for slice_index in range(-(-lines // pa_ref.SLICE_LINES)):
        top = slice_index * pa_ref.SLICE_LINES
        count = min(pa_ref.SLICE_LINES, lines - top)
        y, x = np.mgrid[top:top + count, 0:output_width]
        coordinates, outside = pa_ref.map_coordinates(
            poses[slice_index], x, y, source.mesh, settings.cell_width, settings.cell_height)
        inside = ~outside
        index = (y * output_width + x)[inside]
        keys = []
        for channel in range(3):
            column0 = coordinates[..., 2 * channel][inside] >> 6
            row0 = coordinates[..., 2 * channel + 1][inside] >> 6
            for step_y in (0, 1):
                for step_x in (0, 1):
                    column = column0 + step_x
                    row = row0 + step_y
                    keep = np.ones(column.shape, dtype=bool)
                    if settings.border_mode:
                        keep = ((column >= 0) & (column < settings.width) &
                                (row >= 0) & (row < settings.height))
                    column = np.clip(column, 0, settings.width - 1)
                    row = np.clip(row, 0, settings.height - 1)
                    tile = (row >> 3) * tiles_per_row + (column >> 3)
                    keys.append(tile[keep] * pixels + index[keep])
        if not keys:
            continue
        keys = np.sort(np.concatenate(keys))
        tiles = keys // pixels
        starts = np.ones(len(tiles), dtype=bool)
        starts[1:] = tiles[1:] != tiles[:-1]
        tiles, uses = tiles[starts], keys[starts] % pixels
        fresh = first[tiles] < 0
        first[tiles[fresh]] = uses[fresh]
    return first.reshape(tile_rows, tiles_per_row)


def stored_bytes(memory, settings, footprint):
    """Stored size of the tiles in footprint: 32 bytes per sector."""
    tiles_per_row = settings.width // 8
    area = memory.read(settings.hdr_base,
                       pa_ref.header_area_bytes(settings.width, settings.height))
    rows, columns = np.nonzero(footprint)
    sectors_per_row = -(-tiles_per_row // 8)
    sector = sectors_per_row * (rows // 4) + columns // 8
    offset = 8 * (rows % 4) + (columns % 8)
    headers = np.asarray(area, dtype=np.int64)[sector * pa_ref.SECTOR_BYTES + offset]
    return int(pa_ref.SECTOR_BYTES * np.sum((headers & 7) + 1))


def prefetch_lead(reads, frame, first_use, settings, output_width, target):
    """Lead of the tile reads over the panel position, in output pixels.

    Every first read of a tile that the frame uses is placed at its first use,
    and the frontier is the furthest first use read so far. The lead at a read
    is the frontier minus the panel position of that clock, and it is taken
    from the first read at which it reached target. Refetches and reads of
    tiles that the frame never uses show nothing about the walk and are left
    out. Returns (reads used, smallest lead, its panel line, smallest slack)
    or None.
    """
    rows = reads[(reads[:, 0] == frame) & (reads[:, 3] < TILE_READ_IDS)]
    if not len(rows):
        return None
    tiles_per_row = settings.width // 8
    slot = (rows[:, 4] - settings.eb_base) // pa_ref.SLOT_BYTES
    valid = (slot >= 0) & (slot < first_use.size)
    rows, slot = rows[valid], slot[valid]
    flat = first_use.reshape(-1)
    _, first_read = np.unique(slot, return_index=True)
    once = np.zeros(len(slot), dtype=bool)
    once[first_read] = True
    use = flat[slot]
    keep = once & (use >= 0)
    rows, use = rows[keep], use[keep]
    if not len(rows):
        return None
    line, column = rows[:, 1], rows[:, 2]
    hact = output_width // 4
    panel = np.where(column < hact, line * output_width + 4 * column, (line + 1) * output_width)
    frontier = np.maximum.accumulate(use)
    lead = frontier - panel
    reached = np.nonzero(lead >= target)[0]
    if not len(reached):
        return len(rows), int(lead.max()), None, int((use - panel).min())
    start = reached[0]
    smallest = start + int(np.argmin(lead[start:]))
    return (len(rows), int(lead[smallest]), int(line[smallest]),
            int((use[start:] - panel[start:]).min()))


def layer_read_order(layer, output_width, lines):
    """Reads of one frame of a layer in issue order, as (line, address, beats)."""
    quads, rows = pa_ref.visible_layer(layer, output_width, lines)
    order = []
    if quads == 0:
        return order
    for row in range(rows):
        address = layer['base'] + row * layer['stride']
        for quad, beats in pa_ref.layer_bursts(address, quads):
            order.append((layer['line'] + row, address + pa_ref.WORD_BYTES * quad, beats))
    return order


def expected_layer_reads(layer, output_width, lines):
    """Reads of one frame of a layer as a count per (address, beats)."""
    expected = {}
    for _, address, beats in layer_read_order(layer, output_width, lines):
        expected[(address, beats)] = expected.get((address, beats), 0) + 1
    return expected


def always_ready(layer, output_width, lines):
    """True if section 10.1.2 lets the layer request at every point of a frame.

    A layer can request when its FIFO has room for the read beside the quads
    it holds and the beats of its reads in flight, it has fewer than 16 reads
    in flight, and fewer than 16 of its pieces are requested in full and not
    yet passed on. The held quads, the beats in flight and the next read are
    disjoint parts of the frame, so together they never exceed the visible
    quads of the layer. Reads in flight and pieces requested in full are both
    counted among the reads already issued, and while a read is left those
    stop one read, or one piece, short of the layer's total. A layer of at
    most one FIFO of quads, 16 reads and 16 pieces thus meets every condition
    from the flush to its last read.
    """
    quads, rows = pa_ref.visible_layer(layer, output_width, lines)
    if quads == 0 or rows == 0:
        return False
    pieces = rows * -(-quads // pa_ref.LAYER_PIECE_QUADS)
    reads = len(layer_read_order(layer, output_width, lines))
    return (quads * rows <= LAYER_FIFO_QUADS and reads <= LAYER_READS_IN_FLIGHT and
            pieces <= LAYER_PIECES_HELD)


def layer_read_check(reads, frame, settings, output_width, lines, complete=True):
    """Layer reads of a frame against section 10.1.2, or None without layers.

    An aborted frame stops reading, so with complete clear the reads that
    are missing at its end are not counted against it.
    """
    rows = reads[reads[:, 0] == frame]
    unused = rows[np.isin(rows[:, 3], UNUSED_IDS)]
    layer_rows = rows[(rows[:, 3] > LAYER_ID_BASE) & (rows[:, 3] <= LAYER_ID_BASE +
                                                      pa_ref.LAYER_COUNT)]
    enabled = {layer['index']: layer for layer in settings.layers}
    if not enabled and not len(layer_rows) and not len(unused):
        return None
    problems = []
    if len(unused):
        problems.append('%d reads on ID %d, which is never issued' % (len(unused), unused[0, 3]))
    total = 0
    for index in range(1, pa_ref.LAYER_COUNT + 1):
        expected = {}
        if index in enabled:
            expected = expected_layer_reads(enabled[index], output_width, lines)
        got = {}
        first_extra = None
        for row in layer_rows[layer_rows[:, 3] == LAYER_ID_BASE + index]:
            key = (int(row[4]), int(row[5]))
            got[key] = got.get(key, 0) + 1
            if first_extra is None and got[key] > expected.get(key, 0):
                first_extra = row
        total += sum(got.values())
        missing = []
        if complete:
            missing = sorted(key for key in expected if expected[key] > got.get(key, 0))
        if first_extra is not None or missing:
            detail = 'layer %d (ID %d): %d reads, expected %d' % (
                index, LAYER_ID_BASE + index, sum(got.values()), sum(expected.values()))
            if first_extra is not None:
                detail += ', first unexpected %x x %d beats at panel line %d' % (
                    first_extra[4], first_extra[5], first_extra[1])
            if missing:
                detail += ', lowest missing %x x %d beats' % missing[0]
            problems.append(detail)
    if problems:
        return False, '; '.join(problems)
    if not complete:
        return True, '%d layer reads up to the abort, each a burst of section 10.1.2' % total
    return True, '%d layer reads, every visible quad once, bursts as section 10.1.2' % total


def layer_order_check(reads, frame, settings, output_width, lines, required=False):
    """Issue order of the layer reads of a frame, or None without layers.

    Each layer must issue its reads row by row, top to bottom, and left to
    right within a row. A read of layer l for line L fails if an always-ready
    layer m still had a read left for a line below L, or for L itself with m
    below l, because section 10.1.2 grants the lowest line first and the
    lower layer on a tie. Other layers may be held by their FIFO and are not
    compared. Only the reads present are checked, so an aborted frame needs no
    special case, and layer_read_check finds the missing ones. With required
    set, a frame without an always-ready layer beside another layer fails.
    """
    rows = reads[reads[:, 0] == frame]
    layer_rows = rows[(rows[:, 3] > LAYER_ID_BASE) & (rows[:, 3] <= LAYER_ID_BASE +
                                                      pa_ref.LAYER_COUNT)]
    order = {}
    ready = []
    for layer in settings.layers:
        sequence = layer_read_order(layer, output_width, lines)
        if sequence:
            order[layer['index']] = sequence
            if always_ready(layer, output_width, lines):
                ready.append(layer['index'])
    if required and not (ready and len(order) > 1):
        return False, ('%d visible layers, always-ready layers %s, so the order between '
                       'layers cannot be checked' % (
                           len(order), ', '.join(str(index) for index in ready) or 'none'))
    if not order and not len(layer_rows):
        return None

    # Replay the log against each layer's own sequence
    position = dict.fromkeys(order, 0)
    compared = 0
    for count, row in enumerate(layer_rows):
        index = int(row[3]) - LAYER_ID_BASE
        sequence = order.get(index, [])
        step = position.get(index, 0)
        address, beats = int(row[4]), int(row[5])
        where = 'panel line %d column %d' % (row[1], row[2])
        if step >= len(sequence):
            return False, ('layer read %d: layer %d %x x %d beats at %s is beyond its %d '
                           'reads' % (count, index, address, beats, where, len(sequence)))
        line, expected_address, expected_beats = sequence[step]
        if (address, beats) != (expected_address, expected_beats):
            return False, ('layer read %d: layer %d read %d is %x x %d beats at %s, expected '
                           '%x x %d beats of line %d' % (
                               count, index, step, address, beats, where, expected_address,
                               expected_beats, line))
        waiting = [other for other in ready
                   if other != index and position[other] < len(order[other])]
        for other in waiting:
            other_line = order[other][position[other]][0]
            if other_line < line or (other_line == line and other < index):
                return False, ('layer read %d: layer %d line %d at %x issued at %s while '
                               'always-ready layer %d waited with line %d' % (
                                   count, index, line, address, where, other, other_line))
        compared += bool(waiting)
        position[index] = step + 1
    ready_text = ', '.join(str(index) for index in ready) or 'none'
    return True, ('%d layer reads of %d layers in row order, always-ready layers %s, %d reads '
                  'checked against a waiting always-ready layer' % (
                      len(layer_rows), len(order), ready_text, compared))


# ------------------------------------------------------------------------------
# Main
# ------------------------------------------------------------------------------

class Comparer:
    def __init__(self, case_directory, dump_directory, max_amplification=None, traffic=True):
        self.case = Case(os.path.join(case_directory, 'case.txt'))
        self.case_directory = case_directory
        self.dump_directory = dump_directory
        self.max_amplification = max_amplification
        self.with_traffic = traffic
        self.memories = {}
        self.sources = {}
        self.passed = 0
        self.failed = 0
        self.figures = {}
        self.order_checked = set()

    def memory(self, eye):
        if eye not in self.memories:
            path = os.path.join(self.case_directory, 'mem_eye%d.hex' % eye)
            self.memories[eye] = pa_ref.Memory.read_hex(
                path, base=self.case.address_high[eye] << 32)
        return self.memories[eye]

    def source(self, eye, settings, errors):
        key = (eye, settings.eb_base, settings.hdr_base, settings.width, settings.height,
               settings.mesh_enable, settings.mesh_base, errors)
        if key not in self.sources:
            self.sources[key] = pa_ref.Source(self.memory(eye), settings, errors)
        return self.sources[key]

    def report(self, eye, frame, check, passed, detail):
        if passed is None:
            result = 'INFO'
        elif passed:
            result = 'PASS'
            self.passed += 1
        else:
            result = 'FAIL'
            self.failed += 1
        print('eye %d frame %d %-10s %s  %s' % (eye, frame, check, result, detail))

    def slice_poses(self, eye, frame, slices_table):
        poses = []
        for slice_index in range(self.case.slices):
            allowed = self.case.allowed_tags(eye, frame, slice_index)
            tag = slices_table.get((frame, slice_index))
            if tag is None:
                if len(allowed) != 1:
                    raise CompareError('slice %d: no latched tag read back, and the case '
                                       'allows tags %s' % (slice_index, sorted(allowed)))
                tag = next(iter(allowed))
            if tag not in allowed:
                raise CompareError('slice %d latched tag %d, allowed %s' % (
                    slice_index, tag, sorted(allowed)))
            poses.append(allowed[tag])
        return poses

    def run_expect(self, eye, frame, check, tables):
        case = self.case
        if check == 'aborted':
            self.report(eye, frame, check, None, 'stream timing only, checked by the testbench')
            return
        if check == 'stream':
            self.run_stream(eye, frame, tables)
            return
        if check not in ('exact', 'underflow', 'accuracy', 'exact_or_underflow'):
            self.report(eye, frame, check, False, 'unknown check')
            return
        path = os.path.join(self.dump_directory, 'eye%d_frame%d.hex' % (eye, frame))
        if not os.path.exists(path):
            self.report(eye, frame, check, False, 'missing dump %s' % path)
            return
        try:
            got = read_frame(path, case)
            poses = self.slice_poses(eye, frame, tables['slices'])
        except CompareError as error:
            self.report(eye, frame, check, False, str(error))
            return

        errors = case.error_ranges(eye, frame)
        candidates = case.register_candidates(eye, frame)
        outcomes = []
        for registers in candidates:
            settings = pa_ref.EyeSettings(registers)
            source = self.source(eye, settings, errors)
            expected, footprint = pa_ref.render_frame(
                self.memory(eye), registers, poses, case.output_width, case.lines, errors,
                want_footprint=True, source=source)
            underflowed = False
            if check == 'exact':
                passed, detail = check_exact(got, expected)
            elif check == 'exact_or_underflow':
                passed, detail = check_exact(got, expected)
                if not passed:
                    underflows = tables['counters'].get((frame, 'UNDERFLOWS'))
                    partial, partial_detail = check_underflow(got, expected,
                                                              settings.fallback_color)
                    if partial and underflows:
                        passed, detail, underflowed = True, partial_detail, True
                    else:
                        detail += ', UNDERFLOWS %s' % underflows
            elif check == 'underflow':
                passed, detail = check_underflow(got, expected, settings.fallback_color)
            else:
                passed, detail = check_accuracy(got, expected)
            outcomes.append((passed, detail, footprint, registers, underflowed))
            if passed:
                break
        passed, detail, footprint, registers, underflowed = outcomes[-1]
        if len(candidates) > 1:
            detail += ' (shadow set %d of %d allowed)' % (len(outcomes), len(candidates))
        self.report(eye, frame, check, passed, detail)
        self.figures.setdefault(eye, []).append('f%d %s' % (frame, 'ok' if passed else 'FAIL'))
        if check == 'accuracy':
            self.figures[eye].append(detail.split(' (')[0])
        if check != 'underflow' and not underflowed and self.with_traffic:
            self.traffic(eye, frame, registers, poses, footprint, tables)
        elif self.with_traffic:
            self.layer_checks(eye, frame, pa_ref.EyeSettings(registers), tables, complete=False)

    def run_stream(self, eye, frame, tables):
        # Whole frame without underflow, pixels left uncompared
        case = self.case
        path = os.path.join(self.dump_directory, 'eye%d_frame%d.hex' % (eye, frame))
        if not os.path.exists(path):
            self.report(eye, frame, 'stream', False, 'missing dump %s' % path)
            return
        try:
            quads = count_quads(path)
            poses = self.slice_poses(eye, frame, tables['slices'])
        except CompareError as error:
            self.report(eye, frame, 'stream', False, str(error))
            return
        expected = case.lines * case.display[0]
        underflows = tables['counters'].get((frame, 'UNDERFLOWS'))
        passed = quads == expected and underflows == 0
        self.report(eye, frame, 'stream', passed,
                    '%d of %d quads, UNDERFLOWS %s, pixels not compared' % (
                        quads, expected, 'not read back' if underflows is None else underflows))
        self.figures.setdefault(eye, []).append('f%d %s' % (frame, 'ok' if passed else 'FAIL'))
        registers = case.register_candidates(eye, frame)[0]
        if self.with_traffic:
            self.traffic(eye, frame, registers, poses, None, tables)

    def traffic(self, eye, frame, registers, poses, footprint, tables):
        case = self.case
        settings = pa_ref.EyeSettings(registers)
        errors = case.error_ranges(eye, frame)
        if footprint is None:
            source = MeshSource(self.memory(eye), settings, errors)
        else:
            source = self.source(eye, settings, errors)
        first_use = tile_first_use(source, settings, poses, case.output_width, case.lines)
        if footprint is None:
            footprint = first_use >= 0
        elif not np.array_equal(first_use >= 0, footprint):
            self.report(eye, frame, 'footprint', False,
                        'first-use map and model footprint disagree on %d tiles' % int(
                            np.count_nonzero((first_use >= 0) != footprint)))
        footprint_bytes = stored_bytes(self.memory(eye), settings, footprint)
        tiles = int(np.count_nonzero(footprint))

        # Port figure, from the reads accepted by the memory model in the frame
        byte_table = tables['bytes']
        tile_bytes = byte_table.get((frame, 'tile'))
        if tile_bytes is None:
            self.report(eye, frame, 'amplify', False, 'no byte count of the frame in the dump')
        else:
            header_bytes = byte_table.get((frame, 'header'), 0)
            ratio = (tile_bytes + header_bytes) / footprint_bytes if footprint_bytes else 0.0
            limit = case.amplify_limit if self.max_amplification is None else \
                self.max_amplification
            passed = None if limit is None else ratio <= limit
            self.report(eye, frame, 'amplify', passed,
                        'port: tile %d + header %d bytes over %d tiles stored in %d bytes = %.4f%s'
                        % (tile_bytes, header_bytes, tiles, footprint_bytes, ratio,
                           '' if limit is None else ' (limit %.2f)' % limit))
            self.figures.setdefault(eye, []).append('amp %.3f' % ratio)

        # Counter figures, read by the CPU model from the start of the next
        # frame, ahead of its prefetch
        counters = tables['counters']
        beats = counters.get((frame, 'TILE_BEATS'))
        sectors = counters.get((frame, 'HDR_READS'))
        if beats is None or sectors is None:
            self.report(eye, frame, 'counters', False, 'TILE_BEATS or HDR_READS not read back')
        elif footprint_bytes:
            ratio = pa_ref.SECTOR_BYTES * (beats + sectors) / footprint_bytes
            self.report(eye, frame, 'counters', None,
                        'TILE_BEATS %d, HDR_READS %d, amplification %.4f, PREFETCH_FILLS %d, '
                        'PF_LATE %d' % (
                            beats, sectors, ratio, counters.get((frame, 'PREFETCH_FILLS'), 0),
                            counters.get((frame, 'PF_LATE'), 0)))
        misses = counters.get((frame, 'MISSES'))
        fills = counters.get((frame, 'PREFETCH_FILLS'))
        retries = counters.get((frame, 'PF_RETRIES'))
        lost = counters.get((frame, 'PF_RETRY_LOST'))
        if None in (misses, fills, retries, lost):
            self.report(eye, frame, 'prefetch', False,
                        'MISSES, PREFETCH_FILLS, PF_RETRIES or PF_RETRY_LOST not read back')
        else:
            uncovered = misses / (misses + fills) if misses + fills else 0.0
            self.report(eye, frame, 'prefetch', None,
                        'MISSES %d, PREFETCH_FILLS %d, uncovered MISSES / (MISSES + '
                        'PREFETCH_FILLS) = %.4f, PF_LOOKUPS %d, PF_RETRIES %d, PF_RETRY_LOST %d'
                        % (misses, fills, uncovered, counters.get((frame, 'PF_LOOKUPS'), 0),
                           retries, lost))
            self.figures.setdefault(eye, []).append(
                'uncovered %.4f retries %d lost %d' % (uncovered, retries, lost))

        self.layer_checks(eye, frame, settings, tables)

        # Lead, from the tile read addresses against the panel position
        prefetch = registers.get('PREFETCH', DEFAULT_PREFETCH) & 0xF
        target = max(2048, prefetch * case.output_width)
        result = prefetch_lead(tables['reads'], frame, first_use, settings, case.output_width,
                               target)
        if result is None:
            # A frame that maps outside the source or whose headers fail reads no tile
            self.report(eye, frame, 'lead', False if case.lead_min is not None else None,
                        'no tile read of the frame in the read log')
            return
        count, lead, line, slack = result
        width = case.output_width
        if line is None:
            detail = ('never reached %d pixels over the panel, largest %d (%.2f lines), '
                      'from %d first reads' % (target, lead, lead / width, count))
            self.figures.setdefault(eye, []).append('lead <%d' % target)
        else:
            detail = ('smallest %d pixels (%.2f lines) at panel line %d after first reaching %d, '
                      'smallest slack %d pixels, from %d first reads' % (
                          lead, lead / width, line, target, slack, count))
            self.figures.setdefault(eye, []).append('lead %.2f' % (lead / width))
        passed = None
        if case.lead_min is not None:
            passed = line is not None and lead >= case.lead_min
            detail += ' (limit %d)' % case.lead_min
        self.report(eye, frame, 'lead', passed, detail)

    def layer_checks(self, eye, frame, settings, tables, complete=True):
        case = self.case
        checked = layer_read_check(tables['reads'], frame, settings, case.output_width,
                                   case.lines, complete)
        if checked is not None:
            self.report(eye, frame, 'layer_reads', checked[0], checked[1])
            if not checked[0]:
                self.figures.setdefault(eye, []).append('layer reads FAIL')

        ordered = layer_order_check(tables['reads'], frame, settings, case.output_width,
                                    case.lines, (eye, frame) in case.order_expects)
        if ordered is not None:
            self.report(eye, frame, 'layer_order', ordered[0], ordered[1])
            self.order_checked.add((eye, frame))
            if not ordered[0]:
                self.figures.setdefault(eye, []).append('layer order FAIL')

    def underflow_figures(self, eye, counters):
        frames = sorted({frame for frame, name in counters if name == 'UNDERFLOWS'})
        counts = [counters[(frame, 'UNDERFLOWS')] for frame in frames]
        return 'underflows %s' % '/'.join(str(count) for count in counts)

    def run(self):
        for eye in (0, 1):
            tables = {
                'slices': read_slices(os.path.join(self.dump_directory, 'eye%d_slices.txt' % eye)),
                'bytes': read_bytes(os.path.join(self.dump_directory, 'eye%d_bytes.txt' % eye)),
                'counters': read_counters(
                    os.path.join(self.dump_directory, 'eye%d_counters.txt' % eye)),
                'reads': read_reads(os.path.join(self.dump_directory, 'eye%d_reads.txt' % eye)),
            }
            for expect_eye, frame, check in self.case.expects:
                if expect_eye == eye:
                    self.run_expect(eye, frame, check, tables)
            if eye in self.figures:
                self.figures[eye].insert(0, self.underflow_figures(eye, tables['counters']))
        if not self.case.expects:
            self.report(0, 0, 'expect', False, 'the case lists no expected frames')
        for eye, frame in sorted(self.case.order_expects - self.order_checked):
            self.report(eye, frame, 'layer_order', False,
                        'expected by the case, but the frame has no read check')
        print('figures: %s' % '; '.join('eye %d %s' % (eye, ', '.join(items))
                                        for eye, items in sorted(self.figures.items())))
        print('compare: %d passed, %d failed' % (self.passed, self.failed))
        return 1 if self.failed else 0


def main(argv=None):
    parser = argparse.ArgumentParser(description='compare dumped frames against the model')
    parser.add_argument('case_dir')
    parser.add_argument('outdir')
    parser.add_argument('--max-amplification', type=float, default=None,
                        help='fail a frame whose fetch amplification exceeds this ratio')
    parser.add_argument('--no-traffic', action='store_true',
                        help='skip amplification, counters and lead, for dumps written '
                             'without a simulation')
    parser.add_argument('--write-expected', action='store_true',
                        help='write expected_eye<E>_frame<F>.hex next to the dumps')
    arguments = parser.parse_args(argv)
    try:
        comparer = Comparer(arguments.case_dir, arguments.outdir, arguments.max_amplification,
                            not arguments.no_traffic)
        if arguments.write_expected:
            write_expected(comparer, arguments.outdir)
        return comparer.run()
    except (CompareError, OSError, ValueError) as error:
        print('compare: FAILED %s' % error)
        print('compare: 0 passed, 1 failed')
        return 1


def write_expected(comparer, directory):
    """Expected frames with the newest allowed tag of every slice."""
    case = comparer.case
    os.makedirs(directory, exist_ok=True)
    for eye, frame, check in case.expects:
        if check in ('aborted', 'stream'):
            continue
        poses = []
        for slice_index in range(case.slices):
            allowed = case.allowed_tags(eye, frame, slice_index)
            poses.append(allowed[max(allowed)])
        registers = case.register_candidates(eye, frame)[0]
        errors = case.error_ranges(eye, frame)
        settings = pa_ref.EyeSettings(registers)
        expected, _ = pa_ref.render_frame(comparer.memory(eye), registers, poses,
                                          case.output_width, case.lines, errors,
                                          source=comparer.source(eye, settings, errors))
        with open(os.path.join(directory, 'expected_eye%d_frame%d.hex' % (eye, frame)), 'w') as out:
            out.write('\n'.join(pa_ref.quads_to_hex_lines(expected)) + '\n')


if __name__ == '__main__':
    sys.exit(main())
