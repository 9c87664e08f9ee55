# Naive reference for the model self-test

import struct

from wf_layer import OP_DWCONV, OP_FC, ceil_div
from wf_terms import naf_digits


def to_float32(value):
    return struct.unpack("<f", struct.pack("<f", value))[0]


def wrap(value):
    return ((value + (1 << 31)) & 0xFFFFFFFF) - (1 << 31)


def requantize_one(acc, bias, scale, out16, relu):
    """Requantize one accumulator with Python floats rounded through FP32."""
    scale_bits = struct.unpack("<I", struct.pack("<f", scale))[0]
    if (scale_bits >> 23) & 0xFF == 0:
        scale = 0.0
    s = wrap(acc + bias)
    product = to_float32(to_float32(float(s)) * to_float32(scale))
    q = round(product)
    top = 32767 if out16 else 127
    q = max(-top - 1, min(top, q))
    return max(q, 0) if relu else q


def naive_layer(layer, inputs):
    """Return the stored output as nested lists [y][x][c], computed pixel by pixel."""
    x_at = inputs.tolist()
    w = layer.weights.tolist()
    bias = [int(b) for b in layer.bias]
    scale = [float(s) for s in layer.scale]
    if layer.op == OP_FC:
        flat = [int(v) for v in inputs.reshape(-1)]
        out = [[[requantize_one(sum(flat[i] * w[f][i] for i in range(layer.in_c)),
                                bias[f], scale[f], layer.out16, layer.relu)
                 for f in range(layer.out_c)]]]
        return out
    s = layer.stride
    out = []
    for oy in range(layer.out_h):
        row = []
        for ox in range(layer.out_w):
            pixel = []
            for f in range(layer.out_c):
                acc = 0
                for ky in range(layer.kh):
                    iy = oy * s + ky - layer.padt
                    if iy < 0 or iy >= layer.in_h:
                        continue
                    for kx in range(layer.kw):
                        ix = ox * s + kx - layer.padl
                        if ix < 0 or ix >= layer.in_w:
                            continue
                        if layer.op == OP_DWCONV:
                            acc += x_at[iy][ix][f] * w[f][ky][kx]
                        else:
                            acc += sum(x_at[iy][ix][c] * w[f][ky][kx][c]
                                       for c in range(layer.in_c))
                pixel.append(requantize_one(acc, bias[f], scale[f], layer.out16, layer.relu))
            row.append(pixel)
        out.append(row)
    if layer.pool:
        pooled = []
        for py in range(layer.out_h // 2):
            pooled.append([[max(out[2 * py + i][2 * px + j][f] for i in (0, 1) for j in (0, 1))
                            for f in range(layer.out_c)] for px in range(layer.out_w // 2)])
        out = pooled
    return out


def naive_counts(layer, inputs):
    """Return (steps, sum of L, pairs) from operand sets built one step at a time."""
    count = {}

    def terms(value):
        if value not in count:
            count[value] = len(naf_digits(value))
        return count[value]

    s = layer.stride
    chunk_words = 32 if layer.wgt16 else 16
    steps = stepping = pairs = 0

    def run_step(acts, wgts, lmin):
        nonlocal steps, stepping, pairs
        length = lmin
        for lane in range(16):
            a = [terms(acts[c][lane]) for c in range(8)]
            b = [terms(wgts[r][lane]) for r in range(8)]
            length = max(length, max(a) * max(b))
            pairs += sum(a) * sum(b)
        steps += 1
        stepping += length

    def lmin_of(last, two):
        if layer.op == OP_DWCONV:
            reads, words = (2 if layer.act16 else 1), (2 if layer.wgt16 else 1)
        else:
            reads, words = min(4 if layer.act16 else 2, layer.in_wpp), chunk_words
        return max(4, 2 * reads, ceil_div(2 * ceil_div(words + (8 if last else 0), 4),
                                          2 if two else 1))

    if layer.op == OP_FC:
        vector = [int(v) for v in inputs.reshape(-1)]
        for g in range(layer.ngroups):
            for k in range(layer.cpk):
                acts = [[0] * 16 for _ in range(8)]
                wgts = [[0] * 16 for _ in range(8)]
                for lane in range(16):
                    i = 16 * k + lane
                    if i < layer.in_c:
                        acts[0][lane] = vector[i]
                        for r in range(8):
                            if 8 * g + r < layer.out_c:
                                wgts[r][lane] = int(layer.weights[8 * g + r][i])
                run_step(acts, wgts, lmin_of(k == layer.cpk - 1, False))
        return steps, stepping, pairs

    for y_lo in range(0, layer.out_h, layer.t):
        y_hi = min(y_lo + layer.t, layer.out_h)
        for g_lo in range(0, layer.ngroups, layer.tg):
            for g in range(g_lo, min(g_lo + layer.tg, layer.ngroups)):
                for y in range(y_lo, y_hi, 2):
                    rows = [y] if y + 1 >= y_hi else [y, y + 1]
                    for x0 in range(0, layer.out_w, 8):
                        chunks = [(ky, kx, cg) for ky in range(layer.kh)
                                  for kx in range(layer.kw) for cg in range(layer.cpk)]
                        for index, (ky, kx, cg) in enumerate(chunks):
                            lmin = lmin_of(index == len(chunks) - 1, len(rows) == 2)
                            wgts = [[0] * 16 for _ in range(8)]
                            for r in range(8):
                                f = 8 * g + r
                                if f >= layer.out_c:
                                    continue
                                if layer.op == OP_DWCONV:
                                    wgts[r][f % 16] = int(layer.weights[f][ky][kx])
                                else:
                                    for lane in range(16):
                                        c = 16 * cg + lane
                                        if c < layer.in_c:
                                            wgts[r][lane] = int(layer.weights[f][ky][kx][c])
                            for oy in rows:
                                acts = [[0] * 16 for _ in range(8)]
                                iy = oy * s + ky - layer.padt
                                for col in range(8):
                                    ix = (x0 + col) * s + kx - layer.padl
                                    if x0 + col >= layer.out_w or not 0 <= iy < layer.in_h \
                                            or not 0 <= ix < layer.in_w:
                                        continue
                                    for lane in range(16):
                                        c = 16 * ((g >> 1) if layer.op == OP_DWCONV else cg) + lane
                                        if c < layer.in_c:
                                            acts[col][lane] = int(inputs[iy][ix][c])
                                run_step(acts, wgts, lmin)
    return steps, stepping, pairs
