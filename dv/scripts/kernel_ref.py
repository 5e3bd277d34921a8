#!/usr/bin/env python3
"""NumPy reference of the separable 8-tap interpolation kernel (doc/kernel.rst)."""

import argparse
import sys

import numpy as np

TAPS = np.array([-1, 4, -11, 40, 40, -11, 4, -1], dtype=np.int64)
BLOCK = 64
BORDER_BEFORE = 3
BORDER_AFTER = 4
SIDE = BLOCK + BORDER_BEFORE + BORDER_AFTER
SEED = 0x1D2C3B4A

# Scratchpad layout as SoC addresses
WINDOW_BASE = 0x1000_0000
INPUT_BASE = WINDOW_BASE + 0x4_0000
INPUT_PITCH = 256
OUTPUT_BASE = WINDOW_BASE + 0x4_C000
OUTPUT_PITCH = 128

MASK32 = 0xFFFF_FFFF


def pixel_hash(index):
    """The input generator: a 32-bit integer hash of the pixel index."""
    value = (index + SEED) & MASK32
    value = (value * 0x9E37_79B1) & MASK32
    value ^= value >> 15
    value = (value * 0x85EB_CA77) & MASK32
    value ^= value >> 13
    return value & 0xFFFF


def make_input():
    rows, cols = np.meshgrid(np.arange(SIDE), np.arange(SIDE), indexing="ij")
    index = (rows * INPUT_PITCH // 2 + cols).astype(np.uint64)
    value = (index + SEED) & MASK32
    value = (value * 0x9E37_79B1) & MASK32
    value ^= value >> 15
    value = (value * 0x85EB_CA77) & MASK32
    value ^= value >> 13
    return (value & 0xFFFF).astype(np.int64)


def rounding_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def interpolate(image):
    """Horizontal pass to a 16-bit intermediate, then the vertical pass."""
    assert image.shape == (SIDE, SIDE)
    horizontal = np.zeros((SIDE, BLOCK), dtype=np.int64)
    for k, tap in enumerate(TAPS):
        horizontal += tap * image[:, k : k + BLOCK]
    intermediate = np.clip(rounding_shift(horizontal, 8), -32768, 32767)

    vertical = np.zeros((BLOCK, BLOCK), dtype=np.int64)
    for k, tap in enumerate(TAPS):
        vertical += tap * intermediate[k : k + BLOCK, :]
    return np.clip(rounding_shift(vertical, 4), 0, 65535), intermediate


def self_check(image, output):
    """Spot checks of the vectorized form against a per-pixel loop."""
    rng = np.random.default_rng(1)
    for _ in range(64):
        i, j = (int(v) for v in rng.integers(0, BLOCK, size=2))
        column = []
        for k in range(8):
            acc = sum(int(TAPS[m]) * int(image[i + k, j + m]) for m in range(8))
            column.append(max(-32768, min(32767, (acc + 128) >> 8)))
        acc = sum(int(TAPS[k]) * column[k] for k in range(8))
        if max(0, min(65535, (acc + 8) >> 4)) != int(output[i, j]):
            sys.exit("reference self-check failed at (%d, %d)" % (i, j))
    for index in (0, 1, 70, 4567):
        y, x = divmod(index, SIDE)
        if pixel_hash(y * INPUT_PITCH // 2 + x) != int(image[y, x]):
            sys.exit("input generator mismatch at %d" % index)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-o", "--output", required=True, help="expectation file (word lines)")
    args = parser.parse_args()

    image = make_input()
    output, intermediate = interpolate(image)
    self_check(image, output)
    if np.abs(intermediate).max() > 32767:
        sys.exit("the intermediate left the 16-bit range")

    with open(args.output, "w") as out:
        for i in range(BLOCK):
            for j in range(0, BLOCK, 2):
                word = int(output[i, j]) | (int(output[i, j + 1]) << 16)
                out.write("word %08x %08x\n" % (OUTPUT_BASE + i * OUTPUT_PITCH + 2 * j, word))
    clipped = int(np.count_nonzero((output == 0) | (output == 65535)))
    print("kernel_ref: %d outputs, %d clipped to 0 or 65535" % (output.size, clipped))
    return 0


if __name__ == "__main__":
    sys.exit(main())
