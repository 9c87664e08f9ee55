#!/usr/bin/env python3
"""Write the map images and expected CFAR results of the CFAR unit testbench."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import rdr_model  # noqa: E402

SEED = 4417
LOG_MAX = 8701
MAP_MAX = 4096

# Ready patterns of the angle unit side, as the testbench knows them
READY_ALWAYS = 0
READY_RANDOM = 1
READY_STRETCH = 2
READY_AFTER_DONE = 3

DIR_NAMES = {1: "range", 2: "doppler", 3: "both"}
MODE_NAMES = {0: "ca", 1: "go", 2: "so"}


def line_len(guard, tcode):
    return 2 * (guard + (2 << tcode)) + 1


def fit_log2(length, low=3, high=8):
    """Smallest log2 size at least low whose size holds a line of length cells."""
    size = low
    while (1 << size) < length and size < high:
        size += 1
    return size


def noise_map(rng, rb, d, floor=2000, spread=400):
    return rng.integers(floor, floor + spread, size=(rb, d)).astype(np.int64)


def add_targets(rng, L, cells, low=600, high=3000):
    for r, d in cells:
        L[r, d] = min(LOG_MAX, int(L[r, d]) + int(rng.integers(low, high)))
    return L


def random_cells(rng, rb, d, count):
    return [(int(rng.integers(0, rb)), int(rng.integers(0, d))) for _ in range(count)]


def edge_cells(rb, d, span):
    rows = sorted({0, 1, span - 1, span, span + 1,
                   rb - span - 2, rb - span - 1, rb - span, rb - 2, rb - 1})
    cols = sorted({0, 1, d // 2, d - 2, d - 1})
    return [(r, c) for r in rows if 0 <= r < rb for c in cols]


class Case:
    def __init__(self, name, L, direction, mode, guard, tcode, thresh, peak, maxdet,
                 ready=READY_ALWAYS, clear_at=0):
        self.name = name
        self.L = np.asarray(L, dtype=np.int64)
        self.direction = direction
        self.mode = mode
        self.guard = guard
        self.tcode = tcode
        self.thresh = thresh
        self.peak = peak
        self.maxdet = maxdet
        self.ready = ready
        self.clear_at = clear_at
        rb, d = self.L.shape
        assert rb * d <= MAP_MAX and 8 <= rb <= 256 and 8 <= d <= 64
        need = line_len(guard, tcode)
        if direction & 1:
            assert rb >= need, name
        if direction & 2:
            assert d >= need, name

    def render(self):
        rb, d = self.L.shape
        flags, detections, found = rdr_model.cfar(
            self.L, self.direction, self.mode, self.guard, 2 << self.tcode, self.thresh,
            self.peak, self.maxdet)
        head = [self.direction, self.mode, self.guard, self.tcode, self.thresh, int(self.peak),
                self.maxdet, rb.bit_length() - 1, d.bit_length() - 1, self.ready, self.clear_at]
        lines = [self.name, " ".join(str(value) for value in head)]
        lines.append(" ".join(str(int(value)) for value in self.L.reshape(-1)))
        if flags is None:
            lines.append("0")
        else:
            # Flag memory order: index d RB + r
            flat = np.asarray(flags, dtype=np.int64).T.reshape(-1)
            lines.append(str(flat.size) + " " + " ".join(str(int(bit)) for bit in flat))
        lines.append(f"{found} {len(detections)}")
        for r, dop, power, margin in detections:
            lines.append(f"{r} {dop} {power} {margin & 0xFFFF}")
        return "\n".join(lines), found, len(detections)


def directed_cases(rng):
    cases = []

    # Every direction and mode on a mid-size map
    for direction in (1, 2, 3):
        for mode in (0, 1, 2):
            for peak in (0, 1):
                L = add_targets(rng, noise_map(rng, 64, 32), random_cells(rng, 64, 32, 24))
                cases.append(Case(f"dir{DIR_NAMES[direction]}_{MODE_NAMES[mode]}_peak{peak}", L,
                                  direction, mode, 2, 2, 300, peak, 256))

    # Every guard and training size, both directions, on the smallest map that holds the line
    for guard in range(5):
        for tcode in range(4):
            size = fit_log2(line_len(guard, tcode))
            rb, d = 1 << size, 1 << size
            floor = noise_map(rng, rb, d)
            L = add_targets(rng, floor, random_cells(rng, rb, d, max(4, rb * d // 64)))
            mode = (guard + tcode) % 3
            name = f"g{guard}_t{2 << tcode}_{MODE_NAMES[mode]}"
            cases.append(Case(name, L, 3, mode, guard, tcode, 250, (guard + tcode) % 2, 256))

    # Targets at every range edge and across the Doppler wrap
    for direction in (1, 2, 3):
        for mode in (0, 1, 2):
            guard, tcode = 1, 1
            span = guard + (2 << tcode)
            L = noise_map(rng, 32, 16)
            L = add_targets(rng, L, edge_cells(32, 16, span), 800, 1500)
            name = f"edges_{DIR_NAMES[direction]}_{MODE_NAMES[mode]}"
            cases.append(Case(name, L, direction, mode, guard, tcode, 200, 0, 256))

    # Doppler wrap: energy straddling d = 0 and d = D - 1
    for mode in (0, 1, 2):
        L = noise_map(rng, 16, 32)
        for r in range(16):
            L[r, 0] += 1500
            L[r, 31] += 1200
            L[r, 1] += 300
        cases.append(Case(f"wrap_{MODE_NAMES[mode]}", L, 2, mode, 1, 2, 200, 1, 256))

    # Flat and all-zero maps, where every cell passes a zero threshold
    flat = np.full((32, 32), 3000, dtype=np.int64)
    cases.append(Case("flat_thresh0", flat, 3, 0, 2, 1, 0, 1, 256, READY_RANDOM))
    cases.append(Case("flat_thresh1", flat, 3, 1, 2, 1, 1, 0, 256))
    zero = np.zeros((64, 64), dtype=np.int64)
    cases.append(Case("zero_both", zero, 3, 0, 4, 3, 0, 1, 256, READY_STRETCH))
    cases.append(Case("zero_range", zero, 1, 2, 4, 3, 0, 0, 200, READY_AFTER_DONE))
    cases.append(Case("zero_doppler", zero, 2, 1, 0, 0, 0, 0, 256, READY_AFTER_DONE))

    # Adjacent targets, with and without the peak check
    for peak in (0, 1):
        L = noise_map(rng, 32, 32)
        for r, d in ((10, 5), (11, 5), (10, 6), (20, 31), (20, 0), (31, 12), (30, 12)):
            L[r, d] = 5000 + 10 * r + d
        L[15, 15] = L[15, 16] = L[16, 15] = 4500
        for direction in (1, 2, 3):
            cases.append(Case(f"adjacent_{DIR_NAMES[direction]}_peak{peak}", L, direction, peak,
                              1, 1, 400, peak, 256))

    # Detection list limits and backpressure
    L = add_targets(rng, noise_map(rng, 64, 64, 2000, 50), random_cells(rng, 64, 64, 600), 400, 800)
    for maxdet in (0, 1, 100, 256):
        cases.append(Case(f"maxdet{maxdet}", L, 3, 0, 1, 0, 150, 0, maxdet, READY_STRETCH))
    cases.append(Case("maxdet_random_ready", L, 1, 1, 2, 1, 100, 0, 256, READY_RANDOM))
    cases.append(Case("fifo_full_wait", L, 1, 0, 0, 0, 0, 0, 256, READY_AFTER_DONE))

    # Map shapes at the limits
    L = add_targets(rng, noise_map(rng, 8, 8), [(2, 3), (7, 0)])
    cases.append(Case("smallest", L, 3, 0, 0, 0, 100, 0, 256))
    L = add_targets(rng, noise_map(rng, 256, 16), random_cells(rng, 256, 16, 40))
    cases.append(Case("rb256_range", L, 1, 0, 4, 3, 300, 1, 256))
    cases.append(Case("rb256_both", L, 3, 1, 2, 1, 300, 0, 256))
    L = add_targets(rng, noise_map(rng, 8, 64), random_cells(rng, 8, 64, 10))
    cases.append(Case("rb8_d64", L, 2, 2, 4, 3, 200, 1, 256))
    L = add_targets(rng, noise_map(rng, 64, 64), random_cells(rng, 64, 64, 50), 2000, 6000)
    cases.append(Case("largest_values", np.minimum(L, LOG_MAX), 3, 0, 4, 3, 1000, 1, 256))
    top = np.full((64, 64), 65535, dtype=np.int64)
    top[::7, ::5] = 0
    cases.append(Case("full_scale_cells", top, 3, 1, 3, 3, 0, 0, 256, READY_RANDOM))
    spikes = np.zeros((16, 16), dtype=np.int64)
    spikes[3, 4] = spikes[9, 15] = spikes[15, 0] = 65535
    spikes[7, 7] = 65534
    for direction in (1, 2, 3):
        name = f"thresh_max_{DIR_NAMES[direction]}"
        cases.append(Case(name, spikes, direction, 0, 0, 0, 65535, 1, 256))

    # Clear in mid-pass, then the same case from the start
    L = add_targets(rng, noise_map(rng, 64, 32), random_cells(rng, 64, 32, 30))
    cases.append(Case("clear_range_sweep", L, 3, 0, 2, 2, 300, 0, 256, READY_ALWAYS, 700))
    cases.append(Case("clear_doppler_sweep", L, 3, 1, 2, 2, 300, 1, 256, READY_STRETCH, 3000))
    return cases


def random_cases(rng, count):
    cases = []
    for index in range(count):
        while True:
            guard = int(rng.integers(0, 5))
            tcode = int(rng.integers(0, 4))
            direction = int(rng.integers(1, 4))
            need = line_len(guard, tcode)
            log2rb = int(rng.integers(3, 9))
            log2d = int(rng.integers(3, 7))
            if (1 << log2rb) * (1 << log2d) > MAP_MAX:
                continue
            if direction & 1 and (1 << log2rb) < need:
                continue
            if direction & 2 and (1 << log2d) < need:
                continue
            break
        rb, d = 1 << log2rb, 1 << log2d
        floor = noise_map(rng, rb, d, int(rng.integers(0, 6000)), int(rng.integers(1, 800)))
        count = int(rng.integers(0, rb * d // 16 + 2))
        L = add_targets(rng, floor, random_cells(rng, rb, d, count))
        mode = int(rng.integers(0, 3))
        thresh = int(rng.integers(0, 600))
        peak = int(rng.integers(0, 2))
        maxdet = int(rng.integers(0, 257))
        ready = int(rng.integers(0, 4))
        cases.append(Case(f"random{index}", L, direction, mode, guard, tcode, thresh, peak, maxdet,
                          ready))
    return cases


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="folder for cases.txt")
    parser.add_argument("--random", type=int, default=40,
                        help="random cases after the directed ones")
    args = parser.parse_args()
    rng = np.random.default_rng(SEED)
    cases = directed_cases(rng) + random_cases(rng, args.random)
    os.makedirs(args.out, exist_ok=True)
    path = os.path.join(args.out, "cases.txt")
    total_found = 0
    total_written = 0
    with open(path, "w", encoding="ascii") as handle:
        handle.write(f"{len(cases)}\n")
        for case in cases:
            text, found, written = case.render()
            total_found += found
            total_written += written
            handle.write(text + "\n")
    print(f"gen: {len(cases)} cases, {total_found} detections found, {total_written} listed, "
          f"written to {path}")


if __name__ == "__main__":
    main()
