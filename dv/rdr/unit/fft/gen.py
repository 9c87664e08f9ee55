#!/usr/bin/env python3
"""Write the stimulus and expected outputs of the FFT unit testbench."""

import argparse
import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import rdr_model  # noqa: E402

SEED = 20261
SIZES = range(3, 9)
INT16_MIN = -32768
INT16_MAX = 32767
CLEAR_NONE = 0
CLEAR_PARTIAL = 1
CLEAR_DRAINING = 2


def make_block(rng, kind, size):
    """Return (re, im) of one transform's input."""
    if kind == "random":
        return (rng.integers(INT16_MIN, INT16_MAX + 1, size),
                rng.integers(INT16_MIN, INT16_MAX + 1, size))
    if kind == "small":
        return rng.integers(-512, 513, size), rng.integers(-512, 513, size)
    if kind == "extremes":
        choice = np.array([INT16_MIN, INT16_MAX])
        return choice[rng.integers(0, 2, size)], choice[rng.integers(0, 2, size)]
    if kind == "constant":
        value = int(rng.choice([INT16_MIN, INT16_MAX]))
        return np.full(size, value), np.full(size, -1 - value)
    if kind == "alternate":
        signs = np.where(np.arange(size) % 2 == 0, INT16_MAX, INT16_MIN)
        return signs, -1 - signs
    if kind == "impulse":
        re = np.zeros(size, dtype=np.int64)
        im = np.zeros(size, dtype=np.int64)
        re[rng.integers(0, size)] = INT16_MIN
        im[rng.integers(0, size)] = INT16_MAX
        return re, im
    if kind == "tone":
        bin_index = int(rng.integers(0, size))
        angle = 2.0 * np.pi * bin_index * np.arange(size) / size
        return (np.round(30000 * np.cos(angle)).astype(np.int64),
                np.round(30000 * np.sin(angle)).astype(np.int64))
    raise ValueError(kind)


KINDS = ["random", "extremes", "constant", "alternate", "impulse", "tone", "small"]


def gaps_for(rng, mode, size, first):
    """Idle cycles before each sample of one transform."""
    gaps = [0] * size
    if mode in ("between", "inside") and not first:
        gaps[0] = int(rng.integers(0, 3 * size))
    if mode == "inside":
        for index in range(1, size):
            if rng.random() < 0.15:
                gaps[index] = int(rng.integers(1, 6))
    return gaps


def build(out_dir):
    rng = np.random.default_rng(SEED)
    mix = random.Random(SEED)
    passes = []
    samples = []
    expected = []
    tag = 0

    def add_pass(log2m, mask, transforms, mode):
        nonlocal tag
        size = 1 << log2m
        pass_sat = 0
        for index in range(transforms):
            kind = KINDS[(index + mask) % len(KINDS)]
            re, im = make_block(rng, kind, size)
            out_re, out_im, sat = rdr_model.fft_fixed(re, im, log2m, mask)
            pass_sat += int(sat)
            gaps = gaps_for(rng, mode, size, index == 0)
            tag = (tag + 1 + int(rng.integers(0, 1000))) & 0xFFFF
            for position in range(size):
                samples.append((gaps[position], tag, int(re[position]), int(im[position])))
                expected.append((int(out_re[position]), int(out_im[position]),
                                 rdr_model.bitrev(position, log2m), tag,
                                 int(position == size - 1)))
        passes.append((log2m, mask, transforms * size, pass_sat, CLEAR_NONE, mode))

    # Every size with all-ones, all-zeros and random masks
    for log2m in SIZES:
        size = 1 << log2m
        transforms = max(4, min(16, 2048 // size))
        masks = [0xFF, 0x00, mix.randrange(256), mix.randrange(256), mix.randrange(256)]
        modes = ["none", "inside", "between", "inside", "none"]
        for mask, mode in zip(masks, modes):
            add_pass(log2m, mask, transforms, mode)

        # Abandon a partial transform with a clear
        partial = max(1, size // 2 - 1)
        for position in range(partial):
            samples.append((0, 0xFFFF, int(rng.integers(INT16_MIN, INT16_MAX + 1)),
                            int(rng.integers(INT16_MIN, INT16_MAX + 1))))
        passes.append((log2m, 0xFF, partial, 0, CLEAR_PARTIAL, "clear"))

        # Clear with two transforms draining; their outputs are not checked
        for position in range(2 * size):
            samples.append((0, 0xFFFE, int(rng.integers(INT16_MIN, INT16_MAX + 1)),
                            int(rng.integers(INT16_MIN, INT16_MAX + 1))))
        passes.append((log2m, 0x00, 2 * size, -1, CLEAR_DRAINING, "clear"))

    # Odd transform counts with the size changing in both directions
    for log2m in [3, 5, 8, 3, 4, 7, 6, 3, 7, 5, 4, 8, 6]:
        add_pass(log2m, mix.randrange(256), mix.choice([1, 3, 5]),
                 mix.choice(["none", "inside", "between"]))

    with open(os.path.join(out_dir, "passes.txt"), "w", encoding="ascii") as handle:
        for log2m, mask, count, sat, clear, _mode in passes:
            handle.write(f"{log2m} {mask} {count} {sat} {clear}\n")
    with open(os.path.join(out_dir, "input.txt"), "w", encoding="ascii") as handle:
        for gap, sample_tag, re, im in samples:
            handle.write(f"{gap} {sample_tag} {re} {im}\n")
    with open(os.path.join(out_dir, "expect.txt"), "w", encoding="ascii") as handle:
        for re, im, bin_index, sample_tag, last in expected:
            handle.write(f"{re} {im} {bin_index} {sample_tag} {last}\n")
    return passes, samples, expected


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="folder for the vector files")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    passes, samples, expected = build(args.out)
    sat = sum(entry[3] for entry in passes if entry[4] != CLEAR_DRAINING)
    print(f"gen: {len(passes)} passes, {len(samples)} input samples, {len(expected)} outputs, "
          f"{sat} saturations expected, in {args.out}")


if __name__ == "__main__":
    main()
