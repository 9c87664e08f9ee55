# Layer descriptor, checks and arithmetic

import copy
from dataclasses import dataclass, field

import numpy as np

OP_CONV = 0
OP_DWCONV = 1
OP_FC = 2

CODE_OK = 0x00
CODE_AXI_RD = 0x01
CODE_AXI_WR = 0x02
CODE_BAD_OP = 0x10
CODE_BAD_KERNEL = 0x11
CODE_BAD_SHAPE = 0x12
CODE_BAD_TILE = 0x13
CODE_SLOT_CLASH = 0x14
CODE_OVERLAP = 0x15
CODE_CASCADE = 0x16
CODE_ALIGN = 0x17
CODE_WGT_FIT = 0x18

SLOT_WORDS = 192
WGT_SLOT_WORDS = 2048
DESC_BYTES = 64


def ceil_div(a, b):
    return -(-a // b)


def wrap32(values):
    values = np.asarray(values, dtype=np.int64)
    return ((values + (1 << 31)) & 0xFFFFFFFF) - (1 << 31)


@dataclass
class Layer:
    op: int = OP_CONV
    act16: bool = False
    wgt16: bool = False
    out16: bool = False
    relu: bool = False
    pool: bool = False
    stride2: bool = False
    casin: bool = False
    casout: bool = False
    kh: int = 3
    kw: int = 3
    padt: int = 0
    padb: int = 0
    padl: int = 0
    padr: int = 0
    in_w: int = 8
    in_h: int = 8
    in_c: int = 8
    out_c: int = 8
    t: int = 2
    tg: int = 1
    in_a: int = 0
    in_b: int = 1
    in_dbl: bool = False
    out_a: int = 2
    out_b: int = 3
    out_dbl: bool = False
    in_addr: int = 0
    w_addr: int = 0
    out_addr: int = 0
    in_pitch: int = 0
    out_pitch: int = 0
    out_pix: int = 0
    next_s2: int = 0
    weights: np.ndarray = field(default=None, repr=False)
    bias: np.ndarray = field(default=None, repr=False)
    scale: np.ndarray = field(default=None, repr=False)

    # Derived sizes

    @property
    def s2(self):
        return int(bool(self.stride2))

    @property
    def stride(self):
        return self.s2 + 1

    @property
    def is_fc(self):
        return self.op == OP_FC

    @property
    def out_w(self):
        if self.is_fc:
            return 1
        return ((self.in_w + self.padl + self.padr - self.kw) >> self.s2) + 1

    @property
    def out_h(self):
        if self.is_fc:
            return 1
        return ((self.in_h + self.padt + self.padb - self.kh) >> self.s2) + 1

    @property
    def st_w(self):
        return self.out_w >> 1 if self.pool else self.out_w

    @property
    def st_h(self):
        return self.out_h >> 1 if self.pool else self.out_h

    @property
    def in_wpp(self):
        return ceil_div(self.in_c, 4 if self.act16 else 8)

    @property
    def out_wpp(self):
        return ceil_div(self.out_c, 4 if self.out16 else 8)

    @property
    def ngroups(self):
        return ceil_div(self.out_c, 8)

    @property
    def cpk(self):
        return 1 if self.op == OP_DWCONV else ceil_div(self.in_c, 16)

    @property
    def nchunk(self):
        return self.cpk * self.kh * self.kw

    @property
    def group_words(self):
        if self.op == OP_DWCONV:
            return 8 + (2 if self.wgt16 else 1) * self.kh * self.kw
        return 8 + self.nchunk * (32 if self.wgt16 else 16)

    @property
    def wpc(self):
        return 4 if self.act16 else 2

    @property
    def in_rw(self):
        return self.in_wpp * ng_cells(self.in_w, self.s2)

    @property
    def out_rw(self):
        shift = self.next_s2 if self.casout else 0
        return self.out_wpp * ng_cells(self.st_w, shift)

    @property
    def row_tiles(self):
        if self.is_fc:
            return [(0, 1)]
        return [(y, min(y + self.t, self.out_h)) for y in range(0, self.out_h, self.t)]

    @property
    def weight_tiles(self):
        if self.is_fc:
            return [(0, self.ngroups)]
        step = max(self.tg, 1)
        return [(g, min(g + step, self.ngroups)) for g in range(0, self.ngroups, step)]

    def in_slot(self, tile):
        if self.in_dbl and not self.is_fc and tile & 1:
            return self.in_b
        return self.in_a

    def out_slot(self, tile):
        if self.out_dbl and not self.is_fc and tile & 1:
            return self.out_b
        return self.out_a

    # Descriptor encoding

    def words32(self):
        lcfg = ((self.op & 3)
                | int(self.act16) << 4 | int(self.wgt16) << 5 | int(self.out16) << 6
                | int(self.relu) << 7 | int(self.pool) << 8 | int(self.stride2) << 9
                | int(self.casin) << 10 | int(self.casout) << 11
                | (self.kh & 7) << 12 | (self.kw & 7) << 16
                | (self.padt & 3) << 20 | (self.padb & 3) << 22
                | (self.padl & 3) << 24 | (self.padr & 3) << 26)
        lshape = (self.in_w & 0x3FF) | (self.in_h & 0x3FF) << 16
        lchan = (self.in_c & 0x3FFF) | (self.out_c & 0x3FFF) << 16
        ltile = ((self.t & 0xFF) | (self.tg & 0xFF) << 8
                 | (self.in_a & 3) << 16 | (self.in_b & 3) << 18 | int(self.in_dbl) << 20
                 | (self.out_a & 3) << 24 | (self.out_b & 3) << 26 | int(self.out_dbl) << 28)
        lpitch = ((self.in_pitch & 0xFFF) | (self.out_pitch & 0xFFF) << 12
                  | (self.out_pix & 0xFF) << 24)
        return [lcfg, lshape, lchan, ltile, self.in_addr & 0xFFFFFFFF,
                self.w_addr & 0xFFFFFFFF, self.out_addr & 0xFFFFFFFF, lpitch]

    def desc_words64(self):
        words = self.words32()
        return [words[i] | words[i + 1] << 32 for i in range(0, 8, 2)]

    def decoded(self):
        """Return a copy with every field cut to its descriptor width."""
        view = copy.copy(self)
        view.op &= 3
        view.kh &= 7
        view.kw &= 7
        view.padt &= 3
        view.padb &= 3
        view.padl &= 3
        view.padr &= 3
        view.in_w &= 0x3FF
        view.in_h &= 0x3FF
        view.in_c &= 0x3FFF
        view.out_c &= 0x3FFF
        view.t &= 0xFF
        view.tg &= 0xFF
        view.in_pitch &= 0xFFF
        view.out_pitch &= 0xFFF
        view.out_pix &= 0xFF
        return view

    # Weight image

    def weight_words(self):
        """Return the weight region as a list of 64-bit words, group after group."""
        words = []
        wide = self.wgt16
        per_word = 4 if wide else 8
        groups = self.ngroups
        for group in range(groups):
            for row in range(8):
                filt = group * 8 + row
                if filt < self.out_c:
                    bias = int(self.bias[filt]) & 0xFFFFFFFF
                    scale = int(np.float32(self.scale[filt]).view(np.uint32))
                    words.append(bias | scale << 32)
                else:
                    words.append(0)
            block = self._group_values(group)
            words.extend(pack_values(block.reshape(-1, per_word), wide))
        return words

    def _group_values(self, group):
        """Return the weight values of a group in storage order, zero padded."""
        filters = slice(group * 8, group * 8 + 8)
        if self.op == OP_DWCONV:
            values = np.zeros((self.kh, self.kw, 8), dtype=np.int64)
            part = self.weights[filters]
            values[:, :, :part.shape[0]] = np.transpose(part, (1, 2, 0))
            return values
        kernel = self.weights if self.op == OP_CONV else self.weights[:, None, None, :]
        values = np.zeros((self.kh, self.kw, self.cpk, 8, 16), dtype=np.int64)
        part = kernel[filters]
        padded = np.zeros((part.shape[0], self.kh, self.kw, self.cpk * 16), dtype=np.int64)
        padded[..., :self.in_c] = part
        values[:, :, :, :part.shape[0], :] = np.transpose(
            padded.reshape(part.shape[0], self.kh, self.kw, self.cpk, 16), (1, 2, 3, 0, 4))
        return values


def ng_cells(width, shift):
    return ceil_div(width, 8 << shift) << shift


def pack_values(values, wide):
    """Pack rows of 4 INT16 or 8 INT8 values into 64-bit words."""
    values = np.asarray(values, dtype=np.int64)
    lanes = 4 if wide else 8
    bits = 16 if wide else 8
    mask = (1 << bits) - 1
    words = np.zeros(values.shape[0], dtype=np.uint64)
    for lane in range(lanes):
        words |= (values[:, lane] & mask).astype(np.uint64) << np.uint64(lane * bits)
    return [int(w) for w in words]


def pack_pixels(pixels, wide):
    """Pack a [..., C] array into [..., WPP] 64-bit words, channel 0 lowest."""
    pixels = np.asarray(pixels, dtype=np.int64)
    lanes = 4 if wide else 8
    channels = pixels.shape[-1]
    wpp = ceil_div(channels, lanes)
    padded = np.zeros(pixels.shape[:-1] + (wpp * lanes,), dtype=np.int64)
    padded[..., :channels] = pixels
    flat = padded.reshape(-1, lanes)
    return np.array(pack_values(flat, wide), dtype=np.uint64).reshape(pixels.shape[:-1] + (wpp,))


def unpack_pixels(words, channels, wide):
    words = np.asarray(words, dtype=np.uint64)
    lanes = 4 if wide else 8
    bits = 16 if wide else 8
    values = []
    for lane in range(lanes):
        raw = ((words >> np.uint64(lane * bits)) & np.uint64((1 << bits) - 1)).astype(np.int64)
        values.append(np.where(raw >= 1 << (bits - 1), raw - (1 << bits), raw))
    stacked = np.stack(values, axis=-1).reshape(words.shape[:-1] + (-1,))
    return stacked[..., :channels]


# Descriptor check

def check_layer(layer, prev=None, nxt=None, first=True, last=True):
    """Return the lowest failing code of a decoded layer, or CODE_OK."""
    d = layer.decoded()
    codes = []
    fc = d.op == OP_FC
    dw = d.op == OP_DWCONV
    s = 2 if d.stride2 else 1

    # Check the operation
    if d.op == 3 or (fc and (d.pool or d.casin)):
        codes.append(CODE_BAD_OP)

    # Check the kernel
    pads = d.padt | d.padb | d.padl | d.padr
    if d.kh == 0 or d.kw == 0 or (fc and (d.kh != 1 or d.kw != 1 or pads or d.stride2)):
        codes.append(CODE_BAD_KERNEL)

    # Check the shape
    bad_shape = 0 in (d.in_w, d.in_h, d.in_c, d.out_c)
    if d.kh and d.kw:
        bad_shape |= d.in_w + d.padl + d.padr < d.kw or d.in_h + d.padt + d.padb < d.kh
    bad_shape |= dw and d.in_c != d.out_c
    bad_shape |= fc and (d.in_w != 1 or d.in_h != 1)
    shape_ok = not bad_shape and d.kh and d.kw
    if shape_ok:
        bad_shape |= d.st_w == 0 or d.st_h == 0
        bad_shape |= d.out_w > 1023 or d.out_h > 1023 or d.group_words > 16383
        if not d.casin:
            bad_shape |= d.in_pitch < d.in_w * d.in_wpp
        if not d.casout:
            bad_shape |= d.out_pix < d.out_wpp or d.out_pitch < d.st_w * d.out_pix
    if bad_shape:
        codes.append(CODE_BAD_SHAPE)

    # Check the tiles
    if not bad_shape and d.kh and d.kw:
        bad_tile = False
        if fc:
            bad_tile = d.cpk > 8 * (SLOT_WORDS // d.wpc) or d.out_wpp > SLOT_WORDS
        else:
            bad_tile = d.t == 0 or d.t & 1 or d.tg == 0
            in_rows = d.in_h if d.casin else min(d.in_h, (d.t - 1) * s + d.kh)
            bad_tile |= in_rows * d.in_rw > SLOT_WORDS
            if d.casout:
                stored_rows = d.st_h
            else:
                stored_rows = d.t // 2 if d.pool else d.t
            bad_tile |= stored_rows * d.out_rw > SLOT_WORDS
        if bad_tile:
            codes.append(CODE_BAD_TILE)

    # Check the slots
    slots = [d.in_a, d.out_a]
    if not fc and d.in_dbl:
        slots.append(d.in_b)
    if not fc and d.out_dbl:
        slots.append(d.out_b)
    if len(set(slots)) != len(slots):
        codes.append(CODE_SLOT_CLASH)

    # Check the overlap
    if not d.casin and not d.casout and shape_ok:
        in_end = d.in_addr + 8 * d.in_h * d.in_pitch
        out_end = d.out_addr + 8 * d.st_h * d.out_pitch
        if d.in_addr < out_end and d.out_addr < in_end:
            codes.append(CODE_OVERLAP)

    # Check the cascade
    bad_cascade = False
    if d.casin:
        bad_cascade |= first or d.in_dbl or (shape_ok and d.t < d.out_h)
        if prev is not None:
            p = prev.decoded()
            bad_cascade |= (not p.casout or p.out16 != d.act16 or p.st_w != d.in_w
                            or p.st_h != d.in_h or p.out_c != d.in_c or p.out_a != d.in_a)
    if d.casout:
        bad_cascade |= last or (d.out_dbl and not fc)
    if prev is not None and prev.decoded().casout and not d.casin:
        bad_cascade = True
    if bad_cascade:
        codes.append(CODE_CASCADE)

    # Check the alignment
    if d.in_addr & 7 or d.w_addr & 7 or d.out_addr & 7:
        codes.append(CODE_ALIGN)

    # Check the weight slot fit
    if not fc and d.kh and d.kw and d.tg and d.out_c:
        if min(d.tg, d.ngroups) * d.group_words > WGT_SLOT_WORDS:
            codes.append(CODE_WGT_FIT)

    return min(codes) if codes else CODE_OK


# Arithmetic

def layer_acc(layer, inputs):
    """Return INT32 accumulators [OUT_H, OUT_W, OUT_C] of a layer without bias."""
    x = np.asarray(inputs, dtype=np.int64)
    w = np.asarray(layer.weights, dtype=np.int64)
    if layer.op == OP_FC:
        acc = w @ x.reshape(-1)[:layer.in_c]
        return wrap32(acc).reshape(1, 1, -1)
    s = layer.stride
    padded = np.pad(x, ((layer.padt, layer.padb), (layer.padl, layer.padr), (0, 0)))
    oh, ow = layer.out_h, layer.out_w
    acc = np.zeros((oh, ow, layer.out_c), dtype=np.int64)
    for ky in range(layer.kh):
        for kx in range(layer.kw):
            window = padded[ky:ky + s * (oh - 1) + 1:s, kx:kx + s * (ow - 1) + 1:s, :]
            if layer.op == OP_DWCONV:
                acc += window * w[:, ky, kx]
            else:
                acc += np.tensordot(window, w[:, ky, kx, :], axes=([2], [1]))
    return wrap32(acc)


def requantize(acc, bias, scale, out16, relu):
    """Apply bias, FP32 scale, rounding, saturation and ReLU."""
    total = wrap32(np.asarray(acc, dtype=np.int64) + np.asarray(bias, dtype=np.int64))
    scale = np.asarray(scale, dtype=np.float32)
    exponent = (scale.view(np.uint32) >> 23) & 0xFF
    scale = np.where(exponent == 0, np.float32(0), scale).astype(np.float32)
    product = total.astype(np.int32).astype(np.float32) * scale
    rounded = np.rint(product.astype(np.float32))
    limit = 32767 if out16 else 127
    quant = np.clip(rounded, -limit - 1, limit).astype(np.int64)
    if relu:
        quant = np.maximum(quant, 0)
    return quant


def max_pool(values):
    h, w = values.shape[0] >> 1, values.shape[1] >> 1
    v = values[:2 * h, :2 * w]
    return np.maximum(np.maximum(v[0::2, 0::2], v[0::2, 1::2]),
                      np.maximum(v[1::2, 0::2], v[1::2, 1::2]))


def run_layer(layer, inputs):
    """Return the stored output map [ST_H, ST_W, OUT_C] of a layer."""
    acc = layer_acc(layer, inputs)
    out = requantize(acc, layer.bias, layer.scale, layer.out16, layer.relu)
    if layer.pool:
        out = max_pool(out)
    return out
