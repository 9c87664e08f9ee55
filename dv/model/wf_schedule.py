# Pass and step schedule of a layer

from dataclasses import dataclass, field

import numpy as np

from wf_layer import OP_DWCONV, OP_FC, ceil_div
from wf_terms import step_lengths, term_counts


@dataclass
class Pass:
    row_tile: int
    weight_tile: int
    group: int
    y: int
    x0: int
    rows: int
    cols: int
    first_step: int
    steps: int

    @property
    def pixels(self):
        return self.rows * self.cols


@dataclass
class Schedule:
    passes: list
    lengths: np.ndarray
    pairs: np.ndarray
    lmin: np.ndarray
    wgt_hi: np.ndarray = field(default=None)

    @property
    def steps(self):
        return int(self.lengths.size)

    @property
    def stepping(self):
        return int(self.lengths.sum())

    @property
    def total_pairs(self):
        return int(self.pairs.sum())


def min_length(layer, last_chunk, two_steps):
    """Return Lmin of one chunk."""
    wpc = layer.wpc
    if layer.op == OP_DWCONV:
        act_reads = 2 if layer.act16 else 1
        wgt_words = 2 if layer.wgt16 else 1
    else:
        act_reads = min(wpc, layer.in_wpp)
        wgt_words = 32 if layer.wgt16 else 16
    wgt_reads = ceil_div(wgt_words + (8 if last_chunk else 0), 4)
    return max(4, 2 * act_reads, ceil_div(2 * wgt_reads, 2 if two_steps else 1))


def build_schedule(layer, inputs):
    """Enumerate the steps of a layer in issue order with their lengths and term pairs."""
    if layer.op == OP_FC:
        return _fc_schedule(layer, inputs)
    s = layer.stride
    oh, ow = layer.out_h, layer.out_w
    chunks = [(ky, kx, cg) for ky in range(layer.kh) for kx in range(layer.kw)
              for cg in range(layer.cpk)]
    lmin_pair = [min_length(layer, i == len(chunks) - 1, True) for i in range(len(chunks))]
    lmin_one = [min_length(layer, i == len(chunks) - 1, False) for i in range(len(chunks))]

    # Enumerate passes and steps
    passes = []
    rec_y, rec_x0, rec_g, rec_chunk, rec_lmin = [], [], [], [], []
    for row_tile, (y_lo, y_hi) in enumerate(layer.row_tiles):
        for weight_tile, (g_lo, g_hi) in enumerate(layer.weight_tiles):
            for group in range(g_lo, g_hi):
                for y in range(y_lo, y_hi, 2):
                    rows = 2 if y + 1 < y_hi else 1
                    for x0 in range(0, ow, 8):
                        first = len(rec_y)
                        for index in range(len(chunks)):
                            lmin = lmin_pair[index] if rows == 2 else lmin_one[index]
                            for row in range(rows):
                                rec_y.append(y + row)
                                rec_x0.append(x0)
                                rec_g.append(group)
                                rec_chunk.append(index)
                                rec_lmin.append(lmin)
                        passes.append(Pass(row_tile, weight_tile, group, y, x0, rows,
                                           min(8, ow - x0), first, len(rec_y) - first))

    # Gather activation term counts
    chunk_arr = np.array(chunks, dtype=np.int64).reshape(-1, 3)[np.array(rec_chunk)]
    ky, kx, cg = chunk_arr[:, 0], chunk_arr[:, 1], chunk_arr[:, 2]
    out_y = np.array(rec_y)
    x0 = np.array(rec_x0)
    group = np.array(rec_g)
    cpad = ceil_div(layer.in_c, 16) * 16
    width = (ow + 8) * s + layer.kw + layer.padl + layer.padr
    counts = np.zeros((layer.in_h + layer.padt + layer.padb, width, cpad), dtype=np.int8)
    counts[layer.padt:layer.padt + layer.in_h, layer.padl:layer.padl + layer.in_w,
           :layer.in_c] = term_counts(inputs)
    column = x0[:, None] + np.arange(8)[None, :]
    valid = column < ow
    in_row = out_y * s + ky
    in_col = column * s + kx[:, None]
    lane = np.arange(16)
    if layer.op == OP_DWCONV:
        chan = (group >> 1)[:, None] * 16 + lane[None, :]
    else:
        chan = cg[:, None] * 16 + lane[None, :]
    act = counts[in_row[:, None, None], in_col[:, :, None], chan[:, None, :]]
    act = act * valid[:, :, None]

    # Gather weight term counts
    filters = layer.ngroups * 8
    filt = group[:, None] * 8 + np.arange(8)[None, :]
    if layer.op == OP_DWCONV:
        wc = np.zeros((filters, layer.kh, layer.kw), dtype=np.int8)
        wc[:layer.out_c] = term_counts(layer.weights)
        own = wc[filt, ky[:, None], kx[:, None]]
        hit = lane[None, None, :] == (filt % 16)[:, :, None]
        wgt = np.where(hit, own[:, :, None], 0).astype(np.int8)
    else:
        wc = np.zeros((filters, layer.kh, layer.kw, cpad), dtype=np.int8)
        wc[:layer.out_c, :, :, :layer.in_c] = term_counts(layer.weights)
        wgt = wc[filt[:, :, None], ky[:, None, None], kx[:, None, None], chan[:, None, :]]

    lengths, pairs = step_lengths(act, wgt, np.array(rec_lmin))
    return Schedule(passes, lengths, pairs, np.array(rec_lmin))


def _fc_schedule(layer, inputs):
    cpad = layer.cpk * 16
    vector = np.zeros(cpad, dtype=np.int8)
    vector[:layer.in_c] = term_counts(np.asarray(inputs).reshape(-1)[:layer.in_c])
    filters = layer.ngroups * 8
    wc = np.zeros((filters, cpad), dtype=np.int8)
    wc[:layer.out_c, :layer.in_c] = term_counts(layer.weights)
    chunk_words = 32 if layer.wgt16 else 16

    passes = []
    act = np.zeros((layer.ngroups * layer.cpk, 8, 16), dtype=np.int8)
    wgt = np.zeros_like(act)
    lmin = np.zeros(layer.ngroups * layer.cpk, dtype=np.int64)
    wgt_hi = np.zeros_like(lmin)
    step = 0
    for group in range(layer.ngroups):
        passes.append(Pass(0, 0, group, 0, 0, 1, 1, step, layer.cpk))
        for chunk in range(layer.cpk):
            act[step, 0] = vector[chunk * 16:chunk * 16 + 16]
            wgt[step] = wc[group * 8:group * 8 + 8, chunk * 16:chunk * 16 + 16]
            lmin[step] = min_length(layer, chunk == layer.cpk - 1, False)
            wgt_hi[step] = group * layer.group_words + 8 + (chunk + 1) * chunk_words
            step += 1
    lengths, pairs = step_lengths(act, wgt, lmin)
    return Schedule(passes, lengths, pairs, lmin, wgt_hi)
