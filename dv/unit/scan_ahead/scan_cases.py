#!/usr/bin/python3
# ==============================================================================
# scan_cases.py : scan-ahead scenarios and their demand footprints
# ==============================================================================

import argparse
import hashlib
import multiprocessing
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'model'))
import pa_ref  # noqa: E402

# ------------------------------------------------------------------------------
# Scenarios
# ------------------------------------------------------------------------------

WINDOW = dict(src=(768, 768), hact=192, vact=768, line_clocks=269, blank=28)


def warp(roll=0.0, scale=1.0, shift=(0.0, 0.0), perspective=(0.0, 0.0)):
    return dict(roll=roll, scale=scale, shift=shift, perspective=perspective)


ROLL_P10 = warp(10.0, 0.8)
ROLL_LOW = warp(10.0, 0.8, shift=(0.0, 200.0))
STEADY   = dict(ready=100, hdr_ready=100, cap=(0, 0, 0), steady=1)

# Offsets that swing by about 12 pixels from one vertex to the next, so a box
# formed from the wrong cell misses tiles of the right one
WAVE     = dict(amplitude=12.0, period=6.0, chroma=0.1)


def scenario(name, poses, **options):
    case = dict(WINDOW)
    case.update(name=name, poses=poses, lead=4, border=0, mesh=None, lines=[256],
                initial=[0], leads=None, commits=[], stalls=[], jumps=[], aborts=[], resets=[],
                ready=75, hdr_ready=85, demand=74,
                cap=(5, 20, 200), steady=0, seed=1,
                drop=0, drop_again=0, drop_repeat=0, retire_lag=64, retry_bound=0, cleared_by=0)
    case.update(options)
    if case['leads'] is None:
        case['leads'] = [case['lead']] * len(case['lines'])
    return case


SCENARIOS = [
    scenario('identity', [warp()], lines=[768]),
    scenario('roll_p10_s08', [warp(10.0, 0.8)], lines=[768], seed=2),
    scenario('roll_m10_s08', [warp(-10.0, 0.8)], lines=[320], seed=3),
    scenario('roll_p10_s13', [warp(10.0, 1.3)], lines=[320], seed=4),
    scenario('roll_m10_s13', [warp(-10.0, 1.3)], lines=[320], seed=5),
    scenario('perspective', [warp(3.0, 1.0, perspective=(2.0e-4, 1.5e-4))], lines=[320],
             seed=6),
    scenario('lens', [warp(5.0, 0.9)], mesh=(0.03, 0.5), lines=[768], seed=7),
    scenario('border', [warp(10.0, 0.8, shift=(40.0, 0.0))], border=1, lines=[320], seed=8),
    scenario('clamp_edge', [warp(-10.0, 0.8, shift=(-60.0, 30.0))], lines=[320], seed=9),
    scenario('lead1', [ROLL_P10], lead=1, lines=[256], seed=10, **STEADY),
    scenario('lead8', [ROLL_LOW], lead=8, lines=[256], seed=11, **STEADY),
    scenario('lead0', [ROLL_P10], lead=0, lines=[96], seed=12),
    scenario('frames', [warp(10.0, 0.8), warp(-7.0, 1.1, shift=(12.0, -20.0))],
             lines=[400, 300, 100], initial=[0, 1, 0], leads=[4, 2, 0], seed=13),
    scenario('commit', [warp(), warp(10.0, 1.0, shift=(0.0, 80.0)), warp(-6.0, 0.9),
                        warp(4.0, 1.2, shift=(-30.0, -40.0))],
             lines=[320], commits=[(0, 93, 1), (0, 172, 2), (0, 221, 3), (0, 254, 0)], lead=8,
             seed=14),
    scenario('skip', [ROLL_P10], lines=[320], stalls=[(0, 100, 800), (0, 200, 6000)],
             seed=15),
    scenario('abort', [ROLL_P10, warp(-10.0, 1.3)], lines=[200, 200], initial=[0, 1],
             stalls=[(0, 148, 1500)], aborts=[(0, 150, 2000)], seed=16),
    scenario('lens_border', [warp(-10.0, 1.3)], mesh=(0.03, 0.4), border=1, lead=8,
             lines=[320], seed=18),
    scenario('chroma_spread', [warp(-10.0, 1.3)], mesh=(0.04, 0.6), border=1, lead=8,
             lines=[320], seed=21),
    scenario('flush_filters', [warp()], lines=[10, 64], initial=[0, 0], seed=22),
    scenario('full_rate', [ROLL_LOW], lines=[256], demand=100, seed=23, **STEADY),
    scenario('header_slow', [ROLL_P10], hdr_ready=30, lines=[256], seed=19),
    scenario('reset', [ROLL_P10, warp(6.0, 0.9)], lines=[200, 150], initial=[0, 1],
             resets=[(0, 120)], seed=20),
    scenario('skip_lens', [warp(6.0, 0.95)], mesh=WAVE, lines=[320],
             jumps=[(0, 20, 37, 36, 45, 1500), (0, 60, 90, 75, 11, 1500),
                    (0, 100, 150, 119, 133, 1500), (0, 150, 5, 168, 187, 1500),
                    (0, 200, 60, 217, 2, 1500), (0, 250, 120, 264, 95, 1500)],
             seed=24),
    scenario('commit_lens', [warp(5.0, 0.95), warp(-6.0, 1.05, shift=(10.0, -30.0)),
                             warp(8.0, 0.9, shift=(-20.0, 40.0)), warp(0.0, 1.1)],
             mesh=WAVE, lead=8, lines=[384],
             commits=[(0, 29, 1, 150, 800), (0, 125, 2, 40, 800), (0, 221, 3, 111, 800),
                      (0, 317, 0, 170, 800)],
             seed=25),
    scenario('drops', [ROLL_P10], lines=[320], drop=10, seed=26),
    # The smallest lead of at least 2,048 pixels at this width. Every retry
    # must take the port within the bound after its pin retires.
    scenario('drops_lead3', [ROLL_P10], lead=3, lines=[320], drop=10, retire_lag=128,
             retry_bound=48, cap=(0, 0, 0), seed=27),
    # A directory stall lets demand pass the walk, so reports arrive for
    # probes that demand has already reached while the buffer is full
    scenario('drops_twice', [warp(-10.0, 0.8)], lines=[256], stalls=[(0, 120, 2500)], drop=30,
             drop_again=30, retire_lag=480, seed=28),
    scenario('drops_end', [ROLL_P10, warp(-7.0, 1.1, shift=(12.0, -20.0))], lines=[200, 120],
             initial=[0, 1], stalls=[(0, 199, 3000)], drop=15, retire_lag=400, cleared_by=1,
             seed=29),
    scenario('drops_abort', [ROLL_P10, warp(-10.0, 1.3)], lines=[200, 160], initial=[0, 1],
             stalls=[(0, 148, 1500)], aborts=[(0, 150, 2000)], drop=15, retire_lag=400,
             cleared_by=2, seed=30),
    scenario('drops_commit', [warp(), warp(10.0, 1.0, shift=(0.0, 80.0)), warp(-6.0, 0.9),
                              warp(4.0, 1.2, shift=(-30.0, -40.0))],
             lines=[320], commits=[(0, 93, 1), (0, 172, 2), (0, 221, 3), (0, 254, 0)], lead=8,
             drop=15, retire_lag=400, cleared_by=3, seed=31),
    # Every walk lookup can be dropped, so a tile that the walk requests again
    # on a later line is reported again while its first entry has been lost
    # or passed by demand
    scenario('drops_repeat', [ROLL_P10], lines=[320], drop=25, drop_repeat=1, retire_lag=480,
             seed=32),
    scenario('wide', [warp(10.0, 0.8, shift=(0.0, 500.0))],
             src=(3072, 3072), hact=768, vact=3072, line_clocks=1075, blank=6, lines=[24],
             seed=17, **STEADY),
]


# ------------------------------------------------------------------------------
# Footprints
# ------------------------------------------------------------------------------

def build_mesh(case):
    mesh = np.zeros((pa_ref.MESH_VERTICES, pa_ref.MESH_VERTICES, 6), dtype=np.int64)
    if case['mesh'] is None:
        return mesh
    width, lines = 4 * case['hact'], case['vact']
    row, column = np.mgrid[0:pa_ref.MESH_VERTICES, 0:pa_ref.MESH_VERTICES]
    if isinstance(case['mesh'], dict):
        amplitude = 64 * case['mesh']['amplitude']
        phase = 2 * np.pi / case['mesh']['period']
        for channel in range(3):
            gain = amplitude * (1.0 + case['mesh']['chroma'] * (channel - 1))
            mesh[..., 2 * channel] = np.rint(gain * np.sin(phase * (column + 0.7 * row)))
            mesh[..., 2 * channel + 1] = np.rint(gain * np.cos(phase * (row + 0.6 * column)))
        return np.clip(mesh, -32768, 32767)
    strength, chroma = case['mesh']
    center_x, center_y = width / 2.0, lines / 2.0
    dx = column * (width // 64) - center_x
    dy = row * (lines // 64) - center_y
    radius = (dx / center_x) ** 2 + (dy / center_y) ** 2
    for channel in range(3):
        gain = strength * (1.0 + chroma * (channel - 1))
        mesh[..., 2 * channel] = np.rint(64 * gain * radius * dx)
        mesh[..., 2 * channel + 1] = np.rint(64 * gain * radius * dy)
    return np.clip(mesh, -32768, 32767)


def pose_of(case, settings):
    width = 4 * case['hact']
    matrix = pa_ref.pose_matrix(settings['roll'], settings['scale'], settings['shift'],
                                settings['perspective'], (width, case['vact']), case['src'])
    return pa_ref.pose_from_matrix(matrix)


def footprints(case, pose, mesh, line_count):
    """Tiles each line needs, with the first pixel of the line that needs each."""
    width = 4 * case['hact']
    source_width, source_height = case['src']
    tiles_x, tiles_y = source_width // 8, source_height // 8
    cell_width, cell_height = width // 64, case['vact'] // 64
    use_mesh = mesh if case['mesh'] is not None else None
    border = case['border']

    y, x = np.mgrid[0:line_count, 0:width]
    coordinates, outside = pa_ref.map_coordinates(pose, x, y, use_mesh, cell_width, cell_height)

    # Demand footprint from the model's filter, with the first pixel that needs each tile
    texels = np.zeros((source_height, source_width), dtype=np.int64)
    errors = np.zeros((tiles_y, tiles_x), dtype=bool)
    need = []
    for line in range(line_count):
        mask = np.zeros((tiles_y, tiles_x), dtype=bool)
        inside = ~outside[line]
        pixels = np.flatnonzero(inside)
        tiles, firsts = [], []
        for channel in range(3):
            column_x = coordinates[line, inside, 2 * channel]
            row_y = coordinates[line, inside, 2 * channel + 1]
            pa_ref.filter_channel(texels, errors, column_x, row_y, border, 0, 0, mask)
            for step_y in (0, 1):
                for step_x in (0, 1):
                    column = (column_x >> 6) + step_x
                    row = (row_y >> 6) + step_y
                    keep = np.ones(column.shape, dtype=bool)
                    if border:
                        keep = ((column >= 0) & (column < source_width) &
                                (row >= 0) & (row < source_height))
                    column = np.clip(column, 0, source_width - 1)
                    row = np.clip(row, 0, source_height - 1)
                    tiles.append(((row >> 3) * tiles_x + (column >> 3))[keep])
                    firsts.append(pixels[keep])
        tiles = np.concatenate(tiles) if tiles else np.zeros(0, dtype=np.int64)
        firsts = np.concatenate(firsts) if firsts else np.zeros(0, dtype=np.int64)
        order = np.lexsort((firsts, tiles))
        unique, index = np.unique(tiles[order], return_index=True)
        first_pixel = firsts[order][index]
        if not np.array_equal(unique, np.flatnonzero(mask)):
            raise RuntimeError('line %d: tile list differs from the model footprint' % line)
        order = np.argsort(first_pixel, kind='stable')
        need.append((unique[order], first_pixel[order]))

    return need


# ------------------------------------------------------------------------------
# Output
# ------------------------------------------------------------------------------

def write_case(case, directory):
    os.makedirs(directory, exist_ok=True)
    mesh = build_mesh(case)
    line_count = min(case['vact'], max(case['lines']) + max(case['leads'] + [3]) + 16)
    poses = [pose_of(case, settings) for settings in case['poses']]

    with open(os.path.join(directory, 'case.txt'), 'w') as handle:
        handle.write('src %d %d\n' % case['src'])
        handle.write('disp %d %d %d %d\n' % (case['hact'], case['vact'], case['line_clocks'],
                                             case['blank']))
        handle.write('border %d\n' % case['border'])
        handle.write('mesh %d %d %d\n' % (case['mesh'] is not None, 4 * case['hact'] // 64,
                                          case['vact'] // 64))
        handle.write('lead %d\n' % case['lead'])
        handle.write('ready %d %d\n' % (case['ready'], case['hdr_ready']))
        handle.write('cap %d %d %d\n' % case['cap'])
        handle.write('steady %d\n' % case['steady'])
        handle.write('demand %d\n' % case['demand'])
        if case['drop']:
            handle.write('drop %d %d %d\n' % (case['drop'], case['drop_again'],
                                             case['drop_repeat']))
            handle.write('retire %d %d %d\n' % (case['retire_lag'], case['retry_bound'],
                                                 case['cleared_by']))
        handle.write('seed %d\n' % case['seed'])
        handle.write('need_lines %d\n' % line_count)
        for index, pose in enumerate(poses):
            handle.write('pose %d %s\n' % (index, ' '.join('%d' % value for value in pose)))
        for frame, (lines, initial, lead) in enumerate(zip(case['lines'], case['initial'],
                                                           case['leads'])):
            handle.write('frame %d %d %d %d\n' % (frame, lines, initial, lead))
        for commit in case['commits']:
            handle.write('commit %s\n' % ' '.join('%d' % value for value in commit))
        for frame, line, clocks in case['stalls']:
            handle.write('stall %d %d %d\n' % (frame, line, clocks))
        for jump in case['jumps']:
            handle.write('jump %d %d %d %d %d %d\n' % jump)
        for frame, line, clocks in case['aborts']:
            handle.write('abort %d %d %d\n' % (frame, line, clocks))
        for frame, line in case['resets']:
            handle.write('reset %d %d 0\n' % (frame, line))
        handle.write('end\n')

    with open(os.path.join(directory, 'mesh.hex'), 'w') as handle:
        for row in range(pa_ref.MESH_VERTICES):
            for column in range(pa_ref.MESH_VERTICES):
                word = 0
                for k in range(6):
                    word |= (int(mesh[row, column, k]) & 0xFFFF) << (16 * k)
                handle.write('%024x\n' % word)

    for index, pose in enumerate(poses):
        need = footprints(case, pose, mesh, line_count)
        with open(os.path.join(directory, 'need_%d.txt' % index), 'w') as handle:
            for tiles, firsts in need:
                handle.write('%d %s\n' % (len(tiles), ' '.join(
                    '%d %d' % (x, t) for x, t in zip(firsts, tiles))))
    return line_count


def stamp_of(case):
    sources = [os.path.abspath(__file__), os.path.abspath(pa_ref.__file__)]
    text = repr(sorted(case.items()))
    for path in sources:
        with open(path, 'rb') as handle:
            text += hashlib.sha1(handle.read()).hexdigest()
    return hashlib.sha1(text.encode()).hexdigest()


def generate(job):
    case, directory = job
    stamp = stamp_of(case)
    stamp_path = os.path.join(directory, 'stamp.txt')
    if os.path.exists(stamp_path):
        with open(stamp_path) as handle:
            if handle.read().strip() == stamp:
                return case['name'], 'kept'
    if os.path.exists(stamp_path):
        os.remove(stamp_path)
    lines = write_case(case, directory)
    with open(stamp_path, 'w') as handle:
        handle.write(stamp + '\n')
    return case['name'], '%d poses, %d lines' % (len(case['poses']), lines)


def main(argv=None):
    parser = argparse.ArgumentParser(description='scan-ahead scenarios and footprints')
    parser.add_argument('--out', required=True)
    parser.add_argument('--only', default='')
    parser.add_argument('--skip', default='')
    parser.add_argument('--jobs', type=int, default=2)
    arguments = parser.parse_args(argv)
    selected = [case for case in SCENARIOS
                if (not arguments.only or case['name'] in arguments.only.split(','))
                and case['name'] not in arguments.skip.split(',')]
    if not selected:
        print('scan_cases: no scenario matches %r' % arguments.only)
        return 1
    os.makedirs(arguments.out, exist_ok=True)
    jobs = [(case, os.path.join(arguments.out, case['name'])) for case in selected]
    with multiprocessing.Pool(max(1, arguments.jobs)) as pool:
        for name, note in pool.imap(generate, jobs):
            print('scan_cases: %s, %s' % (name, note))
    with open(os.path.join(arguments.out, 'cases.txt'), 'w') as handle:
        for case in selected:
            handle.write('%s\n' % case['name'])
    return 0


if __name__ == '__main__':
    sys.exit(main())
