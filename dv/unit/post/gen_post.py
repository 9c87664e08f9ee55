#!/usr/bin/env python3
"""Post-processor test vectors with a NumPy float32 reference."""

import argparse
import os
import sys

import numpy as np

SLOT_WORDS = 192
BANKS = 8
PIXELS = 16
CHANNELS = 8
PASS_FIELDS = 24
PASS_BLOCK = PASS_FIELDS + 2 * CHANNELS + CHANNELS * PIXELS
EXP_WORDS = 32
EXP_BLOCK = 1 + 4 * EXP_WORDS

FIELD_NAMES = [
    "out16", "relu", "pool", "out_s2", "ng", "rw", "out_w", "out_h",
    "out_c", "wpp", "y", "x0", "nrows", "ncols", "f0", "nf", "slot",
    "ticket", "claim", "fill", "row0", "tag", "layer_last", "kind",
]

KIND_NUMERIC = 0
KIND_LAYER = 1
KIND_R1 = 2
KIND_R4 = 3
KIND_CLAIM = 4
KIND_EXTRA = 5
KIND_EDGE = 6

R1_SCALE_A = 0x3F555556
R1_SCALE_B = np.float32(14850953 * 2.0**-32).view(np.uint32).item()


def requantize(s, scale_bits, out16, relu):
    """onnxruntime QLinearConv requantization with zero points 0."""
    s = np.asarray(s, dtype=np.int64).astype(np.uint32).view(np.int32)
    scale = np.asarray(scale_bits, dtype=np.uint32).view(np.float32)
    with np.errstate(over="ignore", invalid="ignore"):
        product = s.astype(np.float32) * scale
        q = np.rint(product)
    low, high = (-32768, 32767) if out16 else (-128, 127)
    q = np.clip(q, low, high).astype(np.int64)
    if relu:
        q = np.maximum(q, 0)
    return q


def cell(x, s2):
    return ((x >> (3 + s2)) << s2) | (x & s2)


class Stream:
    def __init__(self, rng):
        self.rng = rng
        self.passes = []
        self.tickets = [0, 0, 0, 0]
        self.next_slot = 0
        self.next_tag = 0

    def take_slot(self):
        slot = self.next_slot
        self.next_slot = (self.next_slot + 1) % 4
        ticket = self.tickets[slot]
        self.tickets[slot] = (ticket + 1) % 8
        return slot, ticket

    def take_tag(self):
        tag = self.next_tag
        self.next_tag = (self.next_tag + 1) % 16
        return tag


def random_scales(rng, count, mode):
    """FP32 scale bit patterns, finite, mostly normal."""
    exps = rng.integers(100, 135, size=count)
    if mode == "wide":
        exps = rng.integers(0, 255, size=count)
    fracs = rng.integers(0, 1 << 23, size=count)
    signs = (rng.random(count) < 0.1).astype(np.int64)
    return (signs << 31) | (exps << 23) | fracs


def numeric_params(rng):
    """One pass of (acc, bias, scale) triples aimed at every rounding case."""
    mode = rng.choice(["target", "target", "ties", "halfway", "exact", "crafted", "wide", "full"])
    bias = rng.integers(-(1 << 31), 1 << 31, size=CHANNELS)
    if mode in ("wide", "full"):
        scales = random_scales(rng, CHANNELS, "wide" if mode == "wide" else "narrow")
        if mode == "wide":
            # Force a few zero and subnormal scales
            pick = rng.random(CHANNELS) < 0.2
            scales[pick] = rng.integers(0, 1 << 23, size=pick.sum())
        sums = rng.integers(-(1 << 31), 1 << 31, size=(CHANNELS, PIXELS))
        small = rng.random((CHANNELS, PIXELS)) < 0.3
        sums[small] = rng.integers(-4096, 4097, size=small.sum())
    elif mode == "target":
        # Aim the product at the output range
        magnitude = np.exp2(rng.uniform(0, 31, size=(CHANNELS, 1)))
        target = np.exp2(rng.uniform(-3, 17, size=(CHANNELS, 1)))
        scales = (target / magnitude).astype(np.float32).view(np.uint32).astype(np.int64)[:, 0]
        limit = np.minimum(magnitude * 2, 2.0**31 - 1).astype(np.int64)
        sums = np.array([rng.integers(-lim, lim + 1, size=PIXELS) for lim in limit[:, 0]])
    elif mode == "exact":
        # Make exact products of 24 to 27 bits, which tie or nearly tie at
        # the FP32 rounding point
        sums = np.zeros((CHANNELS, PIXELS), dtype=np.int64)
        scales = np.zeros(CHANNELS, dtype=np.int64)
        for r in range(CHANNELS):
            total = int(rng.integers(24, 28))
            scale_bits = int(rng.integers(total - 24, 25)) if total > 24 else int(rng.integers(1, 24))
            sum_bits = total - scale_bits
            odd_scale = int(rng.integers(1 << (scale_bits - 1), 1 << scale_bits)) | 1
            exponent = int(rng.integers(-2, 16)) - total
            scales[r] = np.float32(odd_scale * 2.0**exponent).view(np.uint32).item()
            odd_sum = rng.integers(1 << max(sum_bits - 1, 0), 1 << sum_bits, size=PIXELS) | 1
            shift = rng.integers(0, 4, size=PIXELS)
            sums[r] = (odd_sum << shift) * rng.choice([-1, 1], size=PIXELS)
    elif mode == "crafted":
        sums = np.zeros((CHANNELS, PIXELS), dtype=np.int64)
        scales = np.zeros(CHANNELS, dtype=np.int64)
        for r in range(CHANNELS):
            family = rng.integers(0, 3)
            if family == 0:
                scales[r], sums[r] = product_boundary(rng)
            elif family == 1:
                scales[r], sums[r] = sticky_boundary(rng)
            else:
                scales[r], sums[r] = convert_boundary(rng)
    elif mode == "halfway":
        # Land the FP32 product on or next to a half, where double rounding
        # differs from one exact rounding
        sums = rng.integers(1, 1 << 24, size=(CHANNELS, PIXELS))
        sums *= rng.choice([-1, 1], size=(CHANNELS, PIXELS))
        half = rng.integers(0, 300, size=(CHANNELS, 1)) + 0.5
        scales = (half / np.abs(sums[:, :1])).astype(np.float32).view(np.uint32).astype(np.int64)[:, 0]
    else:
        # Make exact halves and their neighbours
        shift = rng.integers(1, 24, size=CHANNELS)
        scales = ((127 - shift) << 23).astype(np.int64)
        sums = np.zeros((CHANNELS, PIXELS), dtype=np.int64)
        for r in range(CHANNELS):
            half = 1 << (shift[r] - 1)
            top = max(1, min((1 << 30) // half, 70000))
            odd = 2 * rng.integers(-top, top, size=PIXELS) + 1
            sums[r] = odd * half + rng.integers(-1, 2, size=PIXELS) * (rng.random(PIXELS) < 0.3)
            sums[r] = np.clip(sums[r], -(1 << 31), (1 << 31) - 1)
    edge = rng.random((CHANNELS, PIXELS)) < 0.02
    sums[edge] = rng.choice([0, -(1 << 31), (1 << 31) - 1, 1, -1], size=edge.sum())
    accs = (sums - bias[:, None]) & 0xFFFFFFFF
    return bias & 0xFFFFFFFF, scales & 0xFFFFFFFF, accs


def product_boundary(rng):
    """Exact products a x b within one FP32 ulp of k + 0.5, so the FP32
    rounding decides which way the integer rounding goes."""
    while True:
        k = int(rng.integers(0, 2000))
        m = int(rng.integers(0, 4))
        q = (2 * k + 1).bit_length() - 2
        top = 1 << (m + 1)
        sums = []
        scale = None
        for delta in rng.integers(-top, top, size=64) | 1:
            word = (2 * k + 1) * (1 << (23 - q + m)) + int(delta)
            for a in range(top + 1, 1 << (m + 9), 2):
                if word % a == 0 and word // a < (1 << 24):
                    break
            else:
                continue
            if scale is None:
                scale = np.float32((word // a) * 2.0 ** -(24 - q + m))
                scale_word = word // a
                shift = 24 - q + m
            if word // a == scale_word:
                sums.append(a)
            if len(sums) == PIXELS:
                break
        if scale is not None:
            sums += [sums[0]] * (PIXELS - len(sums))
            signs = rng.choice([-1, 1], size=PIXELS)
            return int(scale.view(np.uint32)), np.array(sums, dtype=np.int64) * signs


def sticky_boundary(rng):
    """Full 24-bit significands whose product sits at k + 0.5 give or take a
    fraction of an ulp, with the sticky bits reaching down to bit 0."""
    high = int(rng.integers(0, 2))
    q = int(rng.integers(11, 15))
    guard = 22 + high
    width = 47 + high - q
    # Keep the target odd, so both significands can be odd
    pattern = int(rng.integers(0, 3))
    target = 1 << (45 + high - q)
    if pattern == 0:
        target |= (1 << guard) | 1
    elif pattern == 1:
        target |= (1 << guard) | (int(rng.integers(0, 1 << guard)) | 1)
    else:
        target |= (1 << guard) - 1
    mask = np.uint64((1 << width) - 1)
    found = None
    while found is None:
        # Invert odd b modulo 2^64 by Newton steps, which wrap in uint64
        b = rng.integers(1 << 22, 1 << 23, size=4096).astype(np.uint64) * np.uint64(2) + np.uint64(1)
        inverse = b.copy()
        for _ in range(6):
            inverse = inverse * (np.uint64(2) - b * inverse)
        a = (np.uint64(target) * inverse) & mask
        for a_value, b_value in zip(a[(a >= 1 << 23) & (a < 1 << 24)], b[(a >= 1 << 23) & (a < 1 << 24)]):
            if (1 << (46 + high)) <= int(a_value) * int(b_value) < (1 << (47 + high)):
                found = int(a_value), int(b_value)
                break
    a, b = found
    scale = np.float32(b * 2.0 ** (q - 46 - high))
    signs = rng.choice([-1, 1], size=PIXELS)
    return int(scale.view(np.uint32)), np.full(PIXELS, a, dtype=np.int64) * signs


def convert_boundary(rng):
    """Sums whose int-to-FP32 rounding moves the product across k + 0.5."""
    dropped = int(rng.integers(1, 8))
    scale = np.float32(2.0 ** -(dropped + 15))
    sums = []
    for _ in range(PIXELS):
        significand = (1 << 23) | (int(rng.integers(0, 256)) << 15) | (0x4000 - int(rng.integers(0, 2)))
        half = 1 << (dropped - 1)
        choices = [0, half, half + 1, half - 1, half + (half >> 1), int(rng.integers(0, 2 * half))]
        rest = choices[int(rng.integers(0, len(choices)))] & ((1 << dropped) - 1)
        value = (significand << dropped) | rest
        sums.append(value if rng.random() < 0.5 else -value)
    return int(scale.view(np.uint32)), np.array(sums, dtype=np.int64)


def make_pass(fields, bias, scales, accs):
    record = dict(fields)
    record["bias"] = [int(v) & 0xFFFFFFFF for v in bias]
    record["scale"] = [int(v) & 0xFFFFFFFF for v in scales]
    record["acc"] = np.asarray(accs, dtype=np.int64) & 0xFFFFFFFF
    return record


def expected_writes(p):
    """Words the pass must write, as (bank, addr, low, high)."""
    out16 = p["out16"]
    sums = (p["acc"] + np.array(p["bias"])[:, None]) & 0xFFFFFFFF
    values = np.zeros((CHANNELS, PIXELS), dtype=np.int64)
    for r in range(CHANNELS):
        if r < p["nf"]:
            values[r] = requantize(sums[r], p["scale"][r], out16, p["relu"])
    cols = p["ncols"]
    rows = p["nrows"]
    pixels = []
    if p["pool"]:
        if rows == 2:
            for c in range(0, cols - 1, 2):
                group = [(c, 0), (c, 1), (c + 1, 0), (c + 1, 1)]
                best = np.max(np.stack([values[:, 2 * cc + aa] for cc, aa in group]), axis=0)
                xo = (p["x0"] + c) >> 1
                yo = (p["y"] >> 1) - p["row0"]
                pixels.append((xo, yo, best))
    else:
        for c in range(cols):
            for a in range(rows):
                pixels.append((p["x0"] + c, p["y"] + a - p["row0"], values[:, 2 * c + a]))
    words = []
    for xo, yo, vals in pixels:
        if out16:
            word = p["f0"] // 4
            lanes = [int(v) & 0xFFFF for v in vals]
            data = [sum(lanes[i] << (16 * i) for i in range(4)),
                    sum(lanes[4 + i] << (16 * i) for i in range(4))]
            if p["nf"] <= 4:
                data = data[:1]
        else:
            word = p["f0"] // 8
            data = [sum((int(v) & 0xFF) << (8 * i) for i, v in enumerate(vals))]
        for k, value in enumerate(data):
            bank = ((xo >> p["out_s2"]) + word + k) % BANKS
            addr = (p["slot"] * SLOT_WORDS + yo * p["rw"] + (word + k) * p["ng"]
                    + cell(xo, p["out_s2"]))
            assert 0 <= addr < p["slot"] * SLOT_WORDS + SLOT_WORDS, "layout leaves the slot"
            words.append((bank, addr, value & 0xFFFFFFFF, value >> 32))
    return words


def layer_geometry(out_w, out_c, out16, pool, s2):
    st_w = out_w >> 1 if pool else out_w
    wpp = -(-out_c // (4 if out16 else 8))
    stride = s2 + 1
    ng = -(-st_w // (8 * stride)) * stride
    rw = wpp * ng
    return dict(wpp=wpp, ng=ng, rw=rw)


def add_layer(stream, kind, out_w, out_h, out_c, out16, relu, pool, s2, value_mode):
    rng = stream.rng
    geo = layer_geometry(out_w, out_c, out16, pool, s2)
    stored_rows_per_pair = 1 if pool else 2
    pairs_per_tile = max(1, SLOT_WORDS // max(1, geo["rw"] * stored_rows_per_pair))
    pairs_per_tile = int(rng.integers(1, pairs_per_tile + 1))
    pairs = -(-out_h // 2)
    tag = stream.take_tag()
    tiles = [list(range(t, min(t + pairs_per_tile, pairs))) for t in range(0, pairs, pairs_per_tile)]
    for tile_index, tile in enumerate(tiles):
        slot, ticket = stream.take_slot()
        row0 = tile[0] if pool else 2 * tile[0]
        tile_passes = []
        for group in range(-(-out_c // 8)):
            for pair in tile:
                for block in range(-(-out_w // 8)):
                    f0 = 8 * group
                    fields = dict(
                        out16=out16, relu=relu, pool=pool, out_s2=s2, ng=geo["ng"], rw=geo["rw"],
                        out_w=out_w, out_h=out_h, out_c=out_c, wpp=geo["wpp"], y=2 * pair,
                        x0=8 * block, nrows=min(2, out_h - 2 * pair), ncols=min(8, out_w - 8 * block),
                        f0=f0, nf=min(8, out_c - f0), slot=slot, ticket=ticket, claim=0, fill=0,
                        row0=row0, tag=tag, layer_last=0, kind=kind)
                    if value_mode == "numeric":
                        bias, scales, accs = numeric_params(rng)
                    else:
                        bias = rng.integers(-2000, 2001, size=CHANNELS)
                        scales = rng.uniform(0.005, 0.08, size=CHANNELS).astype(np.float32)
                        scales = scales.view(np.uint32).astype(np.int64)
                        accs = rng.integers(-6000, 6001, size=(CHANNELS, PIXELS))
                        # Put values that would win any maximum outside the pass
                        for c in range(8):
                            for a in range(2):
                                if c >= fields["ncols"] or a >= fields["nrows"]:
                                    accs[:, 2 * c + a] = 1 << 28
                    tile_passes.append(make_pass(fields, bias, scales, accs))
        tile_passes[0]["claim"] = 1
        tile_passes[-1]["fill"] = 1
        if tile_index == len(tiles) - 1:
            tile_passes[-1]["layer_last"] = 1
        stream.passes.extend(tile_passes)


def add_r1(stream):
    slot, ticket = stream.take_slot()
    fields = dict(out16=1, relu=0, pool=0, out_s2=0, ng=1, rw=2, out_w=1, out_h=1, out_c=8,
                  wpp=2, y=0, x0=0, nrows=1, ncols=1, f0=0, nf=8, slot=slot, ticket=ticket,
                  claim=1, fill=1, row0=0, tag=stream.take_tag(), layer_last=1, kind=KIND_R1)
    bias = [0] * CHANNELS
    scales = [R1_SCALE_A, R1_SCALE_B, R1_SCALE_A, R1_SCALE_B] * 2
    accs = np.zeros((CHANNELS, PIXELS), dtype=np.int64)
    accs[0:, 0] = [3, 12002, (-3) & 0xFFFFFFFF, (-12002) & 0xFFFFFFFF, 3, 12002, 3, 12002]
    stream.passes.append(make_pass(fields, bias, scales, accs))


EDGE_SCALES = [0x3F000001, 0x3F000000, 0x3EFFFFFF, 0x3FC00000,
               0x46FFFE00, 0x47000000, 0x37800000, 0x3F800000]
EDGE_SUMS = [1, -1, 2, -2, 3, -3, 5, -5, 0, 255, -257, 32767, -32768, 65535,
             (1 << 31) - 1, -(1 << 31)]


def add_edges(stream, out16, relu):
    """Rounding and saturation boundaries around 0.5, 1.5, 127.5 and 32767.5."""
    slot, ticket = stream.take_slot()
    fields = dict(out16=out16, relu=relu, pool=0, out_s2=0, ng=1, rw=16, out_w=8, out_h=2,
                  out_c=8, wpp=2 if out16 else 1, y=0, x0=0, nrows=2, ncols=8, f0=0, nf=8,
                  slot=slot, ticket=ticket, claim=1, fill=1, row0=0, tag=stream.take_tag(),
                  layer_last=1, kind=KIND_EDGE)
    bias = stream.rng.integers(-(1 << 31), 1 << 31, size=CHANNELS)
    sums = np.tile(np.array(EDGE_SUMS, dtype=np.int64), (CHANNELS, 1))
    accs = (sums - bias[:, None]) & 0xFFFFFFFF
    stream.passes.append(make_pass(fields, bias, EDGE_SCALES, accs))


def add_claim(stream):
    # Slot 3 starts one use ahead, so the first pass waits for the testbench.
    stream.tickets[3] = 1
    stream.next_slot = 3
    add_layer(stream, KIND_CLAIM, 8, 2, 8, 0, 0, 0, 0, "layer")


def write_hex(path, words):
    with open(path, "w") as handle:
        for word in words:
            handle.write("%08x\n" % (int(word) & 0xFFFFFFFF))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--numeric", type=int, default=800)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    stream = Stream(rng)

    print("gen_post: claim wait and R1 passes")
    add_claim(stream)
    add_r1(stream)
    add_edges(stream, 1, 0)
    add_edges(stream, 0, 0)
    add_edges(stream, 1, 1)

    print("gen_post: R4 layer, 7 by 7 pooled to 3 by 3")
    add_layer(stream, KIND_R4, 7, 7, 8, 0, 1, 1, 0, "layer")
    add_layer(stream, KIND_R4, 7, 7, 12, 1, 0, 1, 1, "layer")

    print("gen_post: %d numeric passes" % args.numeric)
    numeric_done = 0
    while numeric_done < args.numeric:
        before = len(stream.passes)
        out16 = int(rng.random() < 0.7)
        relu = int(rng.random() < 0.25)
        add_layer(stream, KIND_NUMERIC, 16, 8, 16, out16, relu, 0, 0, "numeric")
        numeric_done += len(stream.passes) - before

    print("gen_post: random layers")
    for _ in range(24):
        out16 = int(rng.integers(0, 2))
        pool = int(rng.integers(0, 2))
        add_layer(stream, KIND_LAYER, int(rng.integers(1, 30)), int(rng.integers(1, 11)),
                  int(rng.integers(1, 41)), out16, int(rng.integers(0, 2)), pool,
                  int(rng.integers(0, 2)), "layer")

    extra = []
    for _ in range(2):
        slot, ticket = 0, stream.tickets[0]
        fields = dict(out16=0, relu=0, pool=0, out_s2=0, ng=1, rw=1, out_w=8, out_h=2, out_c=8,
                      wpp=1, y=0, x0=0, nrows=2, ncols=8, f0=0, nf=8, slot=slot, ticket=ticket,
                      claim=1, fill=1, row0=0, tag=0, layer_last=0, kind=KIND_EXTRA)
        extra.append(make_pass(fields, [0] * 8, [0x3F800000] * 8,
                               rng.integers(0, 100, size=(CHANNELS, PIXELS))))

    pass_words = []
    exp_words = []
    triples = 0
    for index, p in enumerate(stream.passes + extra):
        words = expected_writes(p)
        if p["kind"] == KIND_NUMERIC:
            triples += CHANNELS * PIXELS
        block = [p[name] for name in FIELD_NAMES]
        for r in range(CHANNELS):
            block += [p["bias"][r], p["scale"][r]]
        block += [int(p["acc"][r, k]) for r in range(CHANNELS) for k in range(PIXELS)]
        assert len(block) == PASS_BLOCK
        pass_words += block
        entry = [len(words)]
        for bank, addr, low, high in words:
            entry += [bank, addr, low, high]
        entry += [0] * (EXP_BLOCK - len(entry))
        exp_words += entry

    write_hex(os.path.join(args.outdir, "post_pass.hex"), pass_words)
    write_hex(os.path.join(args.outdir, "post_exp.hex"), exp_words)
    write_hex(os.path.join(args.outdir, "post_count.hex"), [len(stream.passes), len(extra), triples])
    print("gen_post: %d passes, %d extra, %d numeric triples" % (len(stream.passes), len(extra), triples))
    return 0


if __name__ == "__main__":
    sys.exit(main())
