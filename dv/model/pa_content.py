#!/usr/bin/python3
# ==============================================================================
# pa_content.py : ffmpeg test content as RGB10A2
# ==============================================================================

import argparse
import fcntl
import os
import shutil
import subprocess
import sys

import numpy as np

CONTENT_NAMES = ('testsrc2', 'zoneplate', 'noise')
DEFAULT_SIZES = ('768x768',)


class ContentError(Exception):
    pass


# ------------------------------------------------------------------------------
# ffmpeg sources
# ------------------------------------------------------------------------------

def lavfi_source(name, width, height):
    size = '%dx%d' % (width, height)
    if name == 'testsrc2':
        return 'testsrc2=size=%s:rate=1' % size
    if name == 'zoneplate':
        # Chirp rate scaled so the edge frequency stays below Nyquist at any size.
        rate = max(1, round(160 * (768.0 / max(width, height)) ** 2))
        return 'zoneplate=size=%s:rate=1:precision=16:kx2=%d:ky2=%d' % (size, rate, rate)
    if name == 'noise':
        return ('nullsrc=size=%s:rate=1,format=gbrp16le,'
                "geq=r='random(0)*65535':g='random(1)*65535':b='random(2)*65535'" % size)
    raise ContentError('unknown content %r (known: %s)' % (name, ', '.join(CONTENT_NAMES)))


def generate_rgb48(name, width, height):
    """One frame as an H x W x 3 array of 16-bit channels."""
    if shutil.which('ffmpeg') is None:
        raise ContentError('ffmpeg not found on PATH; content cannot be generated')
    command = ['ffmpeg', '-v', 'error', '-nostdin', '-f', 'lavfi',
               '-i', lavfi_source(name, width, height), '-frames:v', '1',
               '-filter_threads', '1', '-pix_fmt', 'rgb48le', '-f', 'rawvideo', '-']
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.PIPE)
    expected = width * height * 6
    if result.returncode != 0 or len(result.stdout) != expected:
        raise ContentError('ffmpeg failed for %s %dx%d (rc %d, %d of %d bytes): %s' % (
            name, width, height, result.returncode, len(result.stdout), expected,
            result.stderr.decode(errors='replace').strip()))
    return np.frombuffer(result.stdout, dtype='<u2').reshape(height, width, 3)


# ------------------------------------------------------------------------------
# Conversion
# ------------------------------------------------------------------------------

def rgb48_to_rgb10(rgb48):
    return ((rgb48.astype(np.int64) * 1023 + 32767) // 65535).astype(np.int64)


def rgb10_to_words(rgb10, alpha=3):
    rgb10 = rgb10.astype(np.uint32)
    return (rgb10[..., 0] | (rgb10[..., 1] << 10) | (rgb10[..., 2] << 20) |
            np.uint32(alpha << 30)).astype('<u4')


def content_path(directory, name, width, height):
    return os.path.join(directory, '%s_%dx%d.rgb10a2' % (name, width, height))


def write_atomic(path, array):
    temporary = '%s.%d.tmp' % (path, os.getpid())
    array.tofile(temporary)
    os.replace(temporary, path)


def write_content(directory, name, width, height):
    os.makedirs(directory, exist_ok=True)
    rgb48 = generate_rgb48(name, width, height)
    base = os.path.join(directory, '%s_%dx%d' % (name, width, height))
    write_atomic(base + '.rgb48', rgb48)
    write_atomic(base + '.rgb10a2', rgb10_to_words(rgb48_to_rgb10(rgb48)))
    return base + '.rgb10a2'


def ensure_content(directory, name, width, height):
    """Generates a content file once, however many cases ask for it at a time.

    Cases run side by side, so the file is generated under an exclusive lock
    and renamed into place whole. A reader never sees a partly written file.
    """
    path = content_path(directory, name, width, height)
    if os.path.exists(path):
        return path
    os.makedirs(directory, exist_ok=True)
    with open(os.path.join(directory, '.content.lock'), 'w') as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not os.path.exists(path):
            write_content(directory, name, width, height)
    return path


def load_content(directory, name, width, height, generate=True):
    """RGB10 channels [H, W, 3]; generated into directory when missing."""
    path = content_path(directory, name, width, height)
    if not os.path.exists(path):
        if not generate:
            raise ContentError('missing content file %s' % path)
        ensure_content(directory, name, width, height)
    words = np.fromfile(path, dtype='<u4')
    if words.size != width * height:
        raise ContentError('content file %s has %d pixels, expected %d' % (
            path, words.size, width * height))
    words = words.reshape(height, width).astype(np.int64)
    return np.stack([words & 0x3FF, (words >> 10) & 0x3FF, (words >> 20) & 0x3FF], axis=-1)


# ------------------------------------------------------------------------------
# Command line
# ------------------------------------------------------------------------------

def main(argv=None):
    parser = argparse.ArgumentParser(description='generate RGB10A2 test content with ffmpeg')
    parser.add_argument('--out', required=True)
    parser.add_argument('--size', action='append', help='WxH, repeatable (default 768x768)')
    parser.add_argument('--name', action='append', choices=CONTENT_NAMES)
    arguments = parser.parse_args(argv)
    failures = 0
    for size in arguments.size or DEFAULT_SIZES:
        width, height = (int(value) for value in size.lower().split('x'))
        for name in arguments.name or CONTENT_NAMES:
            try:
                path = write_content(arguments.out, name, width, height)
                print('content: wrote %s' % path)
            except ContentError as error:
                print('content: FAILED %s' % error, file=sys.stderr)
                failures += 1
    return 1 if failures else 0


if __name__ == '__main__':
    sys.exit(main())
