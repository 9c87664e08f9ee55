"""Radar chain reference model"""

import numpy as np

INT16_MIN = -32768
INT16_MAX = 32767
INT8_MIN = -128
INT8_MAX = 127
TWIDDLE_ENTRIES = 256
LOG_FRAC_BITS = 6


# Constant tables

def twiddle_table():
    """Return (re, im) int64 arrays of W(k) for k = 0 to 255."""
    k = np.arange(TWIDDLE_ENTRIES)
    angle = 2.0 * np.pi * k / TWIDDLE_ENTRIES
    re = np.minimum(INT16_MAX, np.round(32768.0 * np.cos(angle))).astype(np.int64)
    im = np.minimum(INT16_MAX, np.round(-32768.0 * np.sin(angle))).astype(np.int64)
    return re, im


TWIDDLE_RE, TWIDDLE_IM = twiddle_table()


def frac_table():
    f = np.arange(1 << LOG_FRAC_BITS)
    return np.floor(256.0 * np.log2(1.0 + f / 64.0) + 0.5).astype(np.int64)


LOG_FRAC = frac_table()


def bitrev(value, bits):
    result = 0
    for _ in range(bits):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


def bitrev_table(bits):
    return np.array([bitrev(t, bits) for t in range(1 << bits)], dtype=np.int64)


# Saturation helpers

class SatCounter:
    """Counts the values that sat16 changes."""

    def __init__(self):
        self.count = 0

    def sat16(self, value):
        value = np.asarray(value, dtype=np.int64)
        clipped = np.clip(value, INT16_MIN, INT16_MAX)
        self.count += int(np.count_nonzero(clipped != value))
        return clipped


def sat16(value):
    return np.clip(np.asarray(value, dtype=np.int64), INT16_MIN, INT16_MAX)


def sat8(value):
    return np.clip(np.asarray(value, dtype=np.int64), INT8_MIN, INT8_MAX)


# Window and calibration multiplies

def window_multiply(re, im, window, counter=None):
    """Window complex samples part by part. Broadcasts window over leading axes."""
    counter = counter or SatCounter()
    w = np.asarray(window, dtype=np.int64)
    out_re = counter.sat16((np.asarray(re, dtype=np.int64) * w + (1 << 14)) >> 15)
    out_im = counter.sat16((np.asarray(im, dtype=np.int64) * w + (1 << 14)) >> 15)
    return out_re, out_im


def calibrate(re, im, cal_re, cal_im, counter=None):
    counter = counter or SatCounter()
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    out_re = counter.sat16((re * cal_re - im * cal_im + (1 << 14)) >> 15)
    out_im = counter.sat16((re * cal_im + im * cal_re + (1 << 14)) >> 15)
    return out_re, out_im


# Fixed-point FFT

def _scale(value, mask, stage, counter):
    if (mask >> stage) & 1:
        return counter.sat16((value + 1) >> 1)
    return counter.sat16(value)


def _twiddle(re, im, k, counter):
    """Multiply by W(k) per element; k == 0 leaves the value unchanged."""
    w_re = TWIDDLE_RE[k]
    w_im = TWIDDLE_IM[k]
    prod_re = counter.sat16((re * w_re - im * w_im + (1 << 14)) >> 15)
    prod_im = counter.sat16((re * w_im + im * w_re + (1 << 14)) >> 15)
    skip = (k == 0)
    return np.where(skip, re, prod_re), np.where(skip, im, prod_im)


def _butterfly(x_re, x_im, top, bottom, mask, stage, counter):
    a_re, a_im = x_re[..., top], x_im[..., top]
    b_re, b_im = x_re[..., bottom], x_im[..., bottom]
    u_re = _scale(a_re + b_re, mask, stage, counter)
    u_im = _scale(a_im + b_im, mask, stage, counter)
    v_re = _scale(a_re - b_re, mask, stage, counter)
    v_im = _scale(a_im - b_im, mask, stage, counter)
    return u_re, u_im, v_re, v_im


def fft_fixed(re, im, log2m, mask, counter=None):
    """Bit-exact M-point FFT of the radar chain, M = 2**log2m.

    re, im: integer arrays whose last axis holds the M samples in input order
    (leading axes are independent transforms). mask: scaling mask, bit s for
    stage s. Returns (out_re, out_im, sat): int64 arrays in output position
    order t = 0 to M - 1, where position t holds bin bitrev(t), and the number
    of values sat16 changed over all transforms. Pass a SatCounter to
    accumulate the count across calls.
    """
    counter = counter or SatCounter()
    start_count = counter.count
    m = int(log2m)
    size = 1 << m
    x_re = np.array(re, dtype=np.int64, copy=True)
    x_im = np.array(im, dtype=np.int64, copy=True)
    if x_re.shape[-1] != size or x_im.shape != x_re.shape:
        raise ValueError("fft_fixed: last axis must hold %d samples" % size)
    positions = np.arange(size)

    # radix-2 stage for odd m
    stage = 0
    if m % 2:
        span = size // 2
        top = positions[:span]
        bottom = top + span
        u_re, u_im, v_re, v_im = _butterfly(x_re, x_im, top, bottom, mask, 0, counter)
        v_re, v_im = _twiddle(v_re, v_im, top * (TWIDDLE_ENTRIES // size), counter)
        x_re[..., top], x_im[..., top] = u_re, u_im
        x_re[..., bottom], x_im[..., bottom] = v_re, v_im
        stage = 1

    # radix-2^2 stage pairs
    while stage < m:
        span = size >> (stage + 1)
        half = span // 2
        offset = positions % (2 * span)

        # first stage of the pair, -j on the second half of each span
        top = positions[offset < span]
        bottom = top + span
        u_re, u_im, v_re, v_im = _butterfly(x_re, x_im, top, bottom, mask, stage, counter)
        rotate = (top % (2 * span)) >= half
        rot_re = v_im
        rot_im = counter.sat16(np.where(rotate, -v_re, 0))
        v_re = np.where(rotate, rot_re, v_re)
        v_im = np.where(rotate, rot_im, v_im)
        x_re[..., top], x_im[..., top] = u_re, u_im
        x_re[..., bottom], x_im[..., bottom] = v_re, v_im

        # second stage of the pair
        top = positions[(offset % span) < half]
        bottom = top + half
        u_re, u_im, v_re, v_im = _butterfly(x_re, x_im, top, bottom, mask, stage + 1, counter)
        x_re[..., top], x_im[..., top] = u_re, u_im
        x_re[..., bottom], x_im[..., bottom] = v_re, v_im

        # twiddle after the pair
        if span > 2:
            h = (offset >= span).astype(np.int64)
            q = ((offset % span) >= half).astype(np.int64)
            i2 = offset % half
            k = (h + 2 * q) * i2 * (128 // span)
            x_re, x_im = _twiddle(x_re, x_im, k, counter)
        stage += 2

    return x_re, x_im, counter.count - start_count


def fft_bins(re, im, log2m, mask, counter=None):
    """fft_fixed with the outputs placed at their bins (natural order)."""
    out_re, out_im, sat = fft_fixed(re, im, log2m, mask, counter)
    order = np.argsort(bitrev_table(log2m))
    return out_re[..., order], out_im[..., order], sat


# Log power

def log2q(value):
    """log2q of unsigned values below 2**34, elementwise, as int64."""
    x = np.asarray(value, dtype=np.int64)
    if np.any(x < 0) or np.any(x >= (1 << 34)):
        raise ValueError("log2q: argument out of range")
    safe = np.maximum(x, 1)
    exponent = np.frexp(safe.astype(np.float64))[1].astype(np.int64) - 1
    frac = ((safe << 6) >> exponent) - 64
    result = 256 * exponent + LOG_FRAC[frac]
    return np.where(x == 0, 0, result)


def map_value(log_power, shift, offset, map16):
    value = (np.asarray(log_power, dtype=np.int64) >> shift) + offset
    return sat16(value) if map16 else sat8(value)


# CFAR

def _noise(sum_lag, sum_lead, lag_ok, lead_ok, log2t, mode):
    mean_lag = sum_lag >> log2t
    mean_lead = sum_lead >> log2t
    if mode == 0:
        both = (sum_lag + sum_lead) >> (log2t + 1)
    elif mode == 1:
        both = np.maximum(mean_lag, mean_lead)
    elif mode == 2:
        both = np.minimum(mean_lag, mean_lead)
    else:
        raise ValueError("cfar: bad mode %d" % mode)
    return np.where(lag_ok & lead_ok, both, np.where(lag_ok, mean_lag, mean_lead))


def cfar_sweep(L, axis, mode, guard, train, thresh, peak):
    """One CFAR sweep of L (RB x D) along axis 0 (range) or 1 (Doppler).

    Returns (passed, noise) as RB x D arrays.
    """
    L = np.asarray(L, dtype=np.int64)
    lines = L if axis == 1 else L.T
    n = lines.shape[1]
    log2t = train.bit_length() - 1
    j = np.arange(n)
    lag = j[:, None] + np.arange(-guard - train, -guard)[None, :]
    lead = j[:, None] + np.arange(guard + 1, guard + train + 1)[None, :]
    if axis == 1:
        lag_ok = np.ones(n, dtype=bool)
        lead_ok = np.ones(n, dtype=bool)
        lag %= n
        lead %= n
    else:
        lag_ok = lag[:, 0] >= 0
        lead_ok = lead[:, -1] <= n - 1
        lag = np.clip(lag, 0, n - 1)
        lead = np.clip(lead, 0, n - 1)
    sum_lag = lines[:, lag].sum(axis=2)
    sum_lead = lines[:, lead].sum(axis=2)
    noise = _noise(sum_lag, sum_lead, lag_ok[None, :], lead_ok[None, :], log2t, mode)
    passed = lines >= noise + thresh
    if peak:
        if axis == 1:
            before = np.roll(lines, 1, axis=1)
            after = np.roll(lines, -1, axis=1)
            passed &= (lines >= before) & (lines >= after)
        else:
            before_ok = np.ones_like(lines, dtype=bool)
            after_ok = np.ones_like(lines, dtype=bool)
            before_ok[:, 1:] = lines[:, 1:] >= lines[:, :-1]
            after_ok[:, :-1] = lines[:, :-1] >= lines[:, 1:]
            passed &= before_ok & after_ok
    if axis == 0:
        return passed.T, noise.T
    return passed, noise


def cfar(L, direction, mode, guard, train, thresh, peak, maxdet):
    """CFAR over the log power map L (RB x D, indexed L[r, d]).

    direction: 1 range, 2 Doppler, 3 both; mode: 0 CA, 1 GO, 2 SO;
    guard: G; train: T (2, 4, 8 or 16); thresh: THRESH; peak: PEAK flag;
    maxdet: MAXDET.

    Returns (flags_range, detections, found):
      flags_range  RB x D bool array of the range sweep, None when DIR bit 0
                   is clear;
      detections   list of (r, d, power, margin) in output order (r outer,
                   d inner), cut to the first maxdet;
      found        number of detections before the cut (FOUND).
    """
    L = np.asarray(L, dtype=np.int64)
    flags_range = None
    if direction & 1:
        flags_range, _ = cfar_sweep(L, 0, mode, guard, train, thresh, peak)
    if direction & 2:
        passed, noise = cfar_sweep(L, 1, mode, guard, train, thresh, peak)
        detected = passed & flags_range if flags_range is not None else passed
        margin = L - noise
    else:
        detected = flags_range.copy()
        margin = np.zeros_like(L)
    rows, cols = np.nonzero(detected)
    all_detections = [(int(r), int(d), int(L[r, d]), int(margin[r, d]))
                      for r, d in zip(rows, cols)]
    return flags_range, all_detections[:maxdet], len(all_detections)


# SoC memory

FILL_WORD = 0xDEADBEEFDEADBEEF
MASK64 = (1 << 64) - 1
MASK32 = (1 << 32) - 1


class Memory:
    """Sparse 64-bit word memory, byte addressed, unwritten words read FILL_WORD."""

    def __init__(self, words=None):
        self.words = dict(words or {})

    def copy(self):
        return Memory(self.words)

    def read_word(self, addr):
        return self.words.get(addr & MASK32 & ~7, FILL_WORD)

    def write_word(self, addr, value):
        if addr % 8:
            raise ValueError("unaligned word address %x" % addr)
        self.words[addr & MASK32] = value & MASK64

    def read_words(self, addr, count):
        return [self.read_word((addr + 8 * i) & MASK32) for i in range(count)]

    def read_int16(self, addr, count):
        """Return count signed 16-bit values from addr, a multiple of 8."""
        words = self.read_words(addr, (count * 2 + 7) // 8)
        halves = np.array([(w >> (16 * h)) & 0xFFFF for w in words for h in range(4)],
                          dtype=np.int64)[:count]
        return np.where(halves >= 0x8000, halves - 0x10000, halves)

    def read_uint16(self, addr, count):
        words = self.read_words(addr, (count * 2 + 7) // 8)
        return np.array([(w >> (16 * h)) & 0xFFFF for w in words for h in range(4)],
                        dtype=np.int64)[:count]

    def write_int16(self, addr, values):
        values = [int(v) & 0xFFFF for v in values]
        values += [0] * (-len(values) % 4)
        for i in range(0, len(values), 4):
            word = 0
            for h in range(4):
                word |= values[i + h] << (16 * h)
            self.write_word((addr + 2 * i) & MASK32, word)

    def write_words32(self, addr, values):
        values = [int(v) & MASK32 for v in values]
        values += [0] * (len(values) % 2)
        for i in range(0, len(values), 2):
            self.write_word((addr + 4 * i) & MASK32, values[i] | (values[i + 1] << 32))


# Frame descriptor

DESC_BYTES = 80
DESC_WORDS = 20

DESC_LAYOUT = {
    # name: (word, lsb, width)
    "adc_addr": (0, 0, 32),
    "chirp_pitch": (1, 0, 32),
    "chan_pitch": (2, 0, 32),
    "log2n": (3, 0, 4),
    "log2d": (3, 4, 4),
    "c": (3, 8, 3),
    "log2rb": (3, 12, 4),
    "cplx": (3, 16, 1),
    "tick": (3, 17, 1),
    "log2na": (3, 20, 3),
    "rwin_addr": (4, 0, 32),
    "dwin_addr": (5, 0, 32),
    "rmask": (6, 0, 8),
    "dmask": (6, 8, 8),
    "amask": (6, 16, 8),
    "map_addr": (7, 0, 32),
    "pitch": (8, 0, 16),
    "map16": (8, 16, 1),
    "perchan": (8, 17, 1),
    "centre": (8, 18, 1),
    "shift": (8, 20, 4),
    "offset": (9, 0, 16),
    "thresh": (9, 16, 16),
    "dir": (10, 0, 2),
    "mode": (10, 2, 2),
    "g": (10, 4, 3),
    "tcode": (10, 8, 2),
    "peak": (10, 12, 1),
    "det_addr": (11, 0, 32),
    "maxdet": (12, 0, 9),
    "stat_addr": (13, 0, 32),
    "cal0": (14, 0, 32),
    "cal1": (15, 0, 32),
    "cal2": (16, 0, 32),
    "cal3": (17, 0, 32),
}

SIGNED_FIELDS = ("offset",)


def encode_descriptor(fields):
    """Pack a dict of descriptor fields into 20 32-bit words."""
    words = [0] * DESC_WORDS
    for name, value in fields.items():
        word, lsb, width = DESC_LAYOUT[name]
        words[word] |= (int(value) & ((1 << width) - 1)) << lsb
    return words


def decode_descriptor(words):
    """Unpack 20 32-bit words into a dict of fields with derived sizes."""
    desc = {}
    for name, (word, lsb, width) in DESC_LAYOUT.items():
        value = (words[word] >> lsb) & ((1 << width) - 1)
        if name in SIGNED_FIELDS and value >= 1 << (width - 1):
            value -= 1 << width
        desc[name] = value
    desc["cal"] = []
    for c in range(4):
        word = desc["cal%d" % c]
        re, im = word & 0xFFFF, word >> 16
        desc["cal"].append((re - 0x10000 if re >= 0x8000 else re,
                            im - 0x10000 if im >= 0x8000 else im))
    desc["n"] = 1 << desc["log2n"]
    desc["d"] = 1 << desc["log2d"]
    desc["rb"] = 1 << desc["log2rb"]
    desc["na"] = 1 << desc["log2na"]
    desc["t"] = 2 << desc["tcode"]
    desc["words"] = list(words)
    return desc


def read_descriptor(mem, addr):
    words64 = mem.read_words(addr, DESC_BYTES // 8)
    words = []
    for w in words64:
        words += [w & MASK32, w >> 32]
    return decode_descriptor(words)


# Error codes

ERR_RD = 0x01
ERR_WR = 0x02
ERR_ABORT = 0x03
ERR_CREDIT_OVF = 0x04
ERR_BAD_N = 0x10
ERR_BAD_D = 0x11
ERR_BAD_C = 0x12
ERR_BAD_RB = 0x13
ERR_CUBE = 0x14
ERR_MAP = 0x15
ERR_BAD_NA = 0x16
ERR_ALIGN = 0x17
ERR_MAP_PITCH = 0x18
ERR_CFAR_CFG = 0x19
ERR_CFAR_LINE = 0x1A
ERR_DET_MAX = 0x1B
FIELD_NONE = 0xFF

ALIGN_FIELDS = (("adc_addr", 0x00), ("chirp_pitch", 0x04), ("chan_pitch", 0x08),
                ("rwin_addr", 0x10), ("dwin_addr", 0x14), ("map_addr", 0x1C),
                ("pitch", 0x20), ("det_addr", 0x2C), ("stat_addr", 0x34))


def check_descriptor(desc):
    """Return (code, field) of the lowest failing rule, or (0, FIELD_NONE)."""
    failures = []
    log2n, log2d, c, log2rb = desc["log2n"], desc["log2d"], desc["c"], desc["log2rb"]
    if not 3 <= log2n <= 8:
        failures.append((ERR_BAD_N, 0x0C))
    if not 3 <= log2d <= 6:
        failures.append((ERR_BAD_D, 0x0C))
    if not 1 <= c <= 4:
        failures.append((ERR_BAD_C, 0x0C))
    rb_limit = log2n if desc["cplx"] else log2n - 1
    if log2rb < 3 or log2rb > rb_limit:
        failures.append((ERR_BAD_RB, 0x0C))
    if (1 << log2rb) * (1 << log2d) * c > 8192:
        failures.append((ERR_CUBE, 0x0C))
    if (1 << log2rb) * (1 << log2d) > 4096:
        failures.append((ERR_MAP, 0x0C))
    if not 3 <= desc["log2na"] <= 6 or (1 << desc["log2na"]) < c:
        failures.append((ERR_BAD_NA, 0x0C))
    for name, offset in ALIGN_FIELDS:
        if desc[name] % 8:
            failures.append((ERR_ALIGN, offset))
            break
    if desc["pitch"] < 8 * (1 << log2d):
        failures.append((ERR_MAP_PITCH, 0x20))
    if desc["dir"] == 0 or desc["mode"] == 3 or desc["g"] > 4:
        failures.append((ERR_CFAR_CFG, 0x28))
    line = 2 * (desc["g"] + desc["t"]) + 1
    if (desc["dir"] & 1 and (1 << log2rb) < line) or (desc["dir"] & 2 and (1 << log2d) < line):
        failures.append((ERR_CFAR_LINE, 0x28))
    if desc["maxdet"] > 256:
        failures.append((ERR_DET_MAX, 0x30))
    if not failures:
        return 0, FIELD_NONE
    return min(failures)


# Whole frame

def _signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >= 1 << (bits - 1) else value


def map_words(desc, L, log_channel):
    """Return the map rows as lists of 64-bit words, row r then pixel x."""
    d_count, rb = desc["d"], desc["rb"]
    width = 16 if desc["map16"] else 8
    if desc["perchan"]:
        values = [map_value(log_channel[c], desc["shift"], desc["offset"], desc["map16"])
                  for c in range(desc["c"])]
    else:
        values = [map_value(L, desc["shift"], desc["offset"], desc["map16"])]
    pixels = np.arange(d_count)
    bins = pixels ^ (d_count // 2) if desc["centre"] else pixels
    rows = []
    for r in range(rb):
        row = []
        for d in bins:
            word = 0
            for channel, value in enumerate(values):
                word |= (int(value[r, d]) & ((1 << width) - 1)) << (width * channel)
            row.append(word)
        rows.append(row)
    return rows


def record_word(r, d, angle, power, margin, d_count, na):
    doppler = d if d < d_count // 2 else d - d_count
    angle_signed = angle if angle < na // 2 else angle - na
    return ((r & 0xFF) | ((doppler & 0xFF) << 8) | ((angle_signed & 0xFF) << 16)
            | ((power & 0xFFFF) << 32) | ((margin & 0xFFFF) << 48))


class FrameResult:
    """Everything a frame produces; cube arrays are indexed [c, k or d, r]."""

    def __init__(self):
        self.desc = None
        self.cube_range = None
        self.cube_doppler = None
        self.power = None
        self.power_sum = None
        self.log_power = None
        self.log_channel = None
        self.map_rows = None
        self.flags_range = None
        self.detections = []
        self.found = 0
        self.records = []
        self.adc = None
        self.number = None
        self.sat = 0
        self.status = []
        self.writes = []

    def status_words(self, cycles=(0, 0, 0, 0)):
        return self.status[:4] + [int(v) & MASK32 for v in cycles]


def run_frame(desc, mem, frame_number=0, cycles=(0, 0, 0, 0)):
    """Run one frame on mem (not modified) and return a FrameResult.

    desc is a decoded descriptor that passes check_descriptor. The writes
    list holds (address, word) in the order the block completes them: map
    rows, detection records, the status record (cycle fields from cycles).
    """
    result = FrameResult()
    result.desc = desc
    counter = SatCounter()
    n, d_count, c_count, rb, na = desc["n"], desc["d"], desc["c"], desc["rb"], desc["na"]

    # load window tables
    range_window = mem.read_uint16(desc["rwin_addr"], n)
    doppler_window = mem.read_uint16(desc["dwin_addr"], d_count)

    # read ADC samples, [c, k, n]
    adc_re = np.zeros((c_count, d_count, n), dtype=np.int64)
    adc_im = np.zeros((c_count, d_count, n), dtype=np.int64)
    for k in range(d_count):
        for c in range(c_count):
            base = (desc["adc_addr"] + k * desc["chirp_pitch"] + c * desc["chan_pitch"]) & MASK32
            if desc["cplx"]:
                parts = mem.read_int16(base, 2 * n)
                adc_re[c, k], adc_im[c, k] = parts[0::2], parts[1::2]
            else:
                adc_re[c, k] = mem.read_int16(base, n)
    result.adc = (adc_re, adc_im)

    # range pass
    win_re, win_im = window_multiply(adc_re, adc_im, range_window, counter)
    spec_re, spec_im, _ = fft_bins(win_re, win_im, desc["log2n"], desc["rmask"], counter)
    cube_re, cube_im = spec_re[..., :rb], spec_im[..., :rb]
    result.cube_range = (cube_re.copy(), cube_im.copy())

    # Doppler pass, chirps along the last axis
    col_re = np.transpose(cube_re, (0, 2, 1))
    col_im = np.transpose(cube_im, (0, 2, 1))
    win_re, win_im = window_multiply(col_re, col_im, doppler_window, counter)
    dop_re, dop_im, _ = fft_bins(win_re, win_im, desc["log2d"], desc["dmask"], counter)
    result.cube_doppler = (np.transpose(dop_re, (0, 2, 1)).copy(),
                           np.transpose(dop_im, (0, 2, 1)).copy())

    # power, log power and map, [c, r, d]
    power = dop_re * dop_re + dop_im * dop_im
    power_sum = power.sum(axis=0)
    result.power = power
    result.power_sum = power_sum
    result.log_power = log2q(power_sum)
    result.log_channel = log2q(power)
    result.map_rows = map_words(desc, result.log_power, result.log_channel)

    # CFAR
    flags, detections, found = cfar(result.log_power, desc["dir"], desc["mode"], desc["g"],
                                    desc["t"], desc["thresh"], desc["peak"], desc["maxdet"])
    result.flags_range = flags
    result.found = found

    # angle pass
    y_re, y_im = result.cube_doppler
    for r, d, power_value, margin in detections:
        chan_re = np.zeros(na, dtype=np.int64)
        chan_im = np.zeros(na, dtype=np.int64)
        for c in range(c_count):
            cal_re, cal_im = desc["cal"][c]
            chan_re[c], chan_im[c] = calibrate(y_re[c, d, r], y_im[c, d, r], cal_re, cal_im,
                                               counter)
        ang_re, ang_im, _ = fft_bins(chan_re, chan_im, desc["log2na"], desc["amask"], counter)
        angle = int(np.argmax(ang_re * ang_re + ang_im * ang_im))
        angle_signed = angle if angle < na // 2 else angle - na
        result.detections.append({"r": r, "d": d, "power": power_value, "margin": margin,
                                  "angle": angle, "angle_signed": angle_signed})
        result.records.append(record_word(r, d, angle, power_value, margin, d_count, na))

    # status record
    result.sat = min(counter.count, MASK32)
    written = len(result.records)
    result.status = [frame_number & MASK32, (found & 0xFFFF) | (written << 16), result.sat, 0]

    # memory writes in completion order
    for r, row in enumerate(result.map_rows):
        row_addr = desc["map_addr"] + r * desc["pitch"]
        for x, word in enumerate(row):
            result.writes.append(((row_addr + 8 * x) & MASK32, word))
    for i, word in enumerate(result.records):
        result.writes.append(((desc["det_addr"] + 8 * i) & MASK32, word))
    status = result.status_words(cycles)
    for i in range(4):
        result.writes.append(((desc["stat_addr"] + 8 * i) & MASK32,
                              status[2 * i] | (status[2 * i + 1] << 32)))
    return result


def apply_writes(mem, writes):
    for addr, word in writes:
        mem.write_word(addr, word)


# Registers and frame sequencing

REG_ID = 0x000
REG_VERSION = 0x004
REG_CTRL = 0x008
REG_STATUS = 0x00C
REG_IRQ_STATUS = 0x010
REG_IRQ_ENABLE = 0x014
REG_FRAME_ADDR = 0x018
REG_FRAME_PUSH = 0x01C
REG_ERR_INFO = 0x020
REG_FRAMES_DONE = 0x024
REG_CREDITS = 0x028
REG_CONST_SIZE = 0x030
REG_CONST_MEM = 0x034

ID_VALUE = 0x57465244
VERSION_VALUE = 0x00010000
CONST_SIZE_VALUE = 0x01006468
CONST_MEM_VALUE = 0x10002000

CTRL_ENABLE = 1 << 0
CTRL_ABORT = 1 << 1
CTRL_CREDIT_CLR = 1 << 2
CTRL_PWR_EN = 1 << 8

IRQ_FRAME = 1 << 0
IRQ_ERROR = 1 << 1
IRQ_ABORT = 1 << 2
IRQ_PUSH = 1 << 3

PASS_NONE = 0
PASS_WINDOW = 1
PASS_RANGE = 2
PASS_DOPPLER = 3
PASS_CFAR = 4
PASS_STATUS = 5

QUEUE_DEPTH = 2
CREDIT_MAX = 0xFFFF


def err_info(code, field, pass_number, frame):
    return ((code & 0xFF) | ((field & 0xFF) << 8) | ((pass_number & 7) << 16)
            | ((frame & 0xFF) << 24))


class Chain:
    """Frame-level model of the block's queue, errors, credits and memory.

    Time is not modelled: the caller applies events in the order the script
    makes them happen, and every frame that runs is run to its end or to an
    injected failure. Completed frames write their outputs into mem.
    """

    def __init__(self, mem):
        self.mem = mem
        self.reset()

    def reset(self):
        self.enable = False
        self.irq_status = 0
        self.err_info = 0
        self.frames_done = 0
        self.next_number = 0
        self.queue = []
        self.count = 0
        self.debt = 0
        self.results = []

    # APB side

    def push(self, addr):
        """Return the frame number, or None when the push is refused."""
        if len(self.queue) >= QUEUE_DEPTH or self.irq_status & (IRQ_ERROR | IRQ_ABORT):
            self.irq_status |= IRQ_PUSH
            return None
        number = self.next_number
        self.next_number = (self.next_number + 1) & MASK32
        self.queue.append({"number": number, "addr": addr & ~7})
        return number

    def clear_irq(self, bits):
        self.irq_status &= ~bits

    def credit_clear(self):
        self.count = 0
        self.debt = 0

    def credits(self):
        return self.count | (self.debt << 16)

    def tick(self, count=1):
        for _ in range(count):
            if self.debt:
                self.debt -= 1
            elif self.count < CREDIT_MAX:
                self.count += 1
            else:
                self._report(ERR_CREDIT_OVF, FIELD_NONE, PASS_NONE, self.next_number, IRQ_ERROR)

    # frame side

    def _report(self, code, field, pass_number, number, bit):
        self.err_info = err_info(code, field, pass_number, number)
        self.irq_status |= bit
        self.queue = []

    def _settle_credits(self, desc, taken):
        if not desc["tick"]:
            return
        remove = desc["d"] - taken
        from_count = min(remove, self.count)
        self.count -= from_count
        self.debt += remove - from_count

    def head(self):
        """Return (entry, desc, code, field) of the frame that starts next."""
        entry = self.queue[0]
        desc = read_descriptor(self.mem, entry["addr"])
        code, field = check_descriptor(desc)
        return entry, desc, code, field

    def run_next(self, cycles=(0, 0, 0, 0), desc_read_error=False):
        """Start the head frame and run it to completion.

        Returns the FrameResult, or None when the frame fails its
        descriptor read or check (the error is then reported).
        """
        entry, desc, code, field = self.head()
        if desc_read_error:
            code, field = ERR_RD, FIELD_NONE
        if code:
            self._report(code, field, PASS_NONE, entry["number"], IRQ_ERROR)
            return None
        self.queue.pop(0)
        if desc["tick"]:
            if self.count < desc["d"]:
                raise RuntimeError("frame %d needs %d credits, %d present"
                                   % (entry["number"], desc["d"], self.count))
            self.count -= desc["d"]
        result = run_frame(desc, self.mem, entry["number"], cycles)
        result.number = entry["number"]
        apply_writes(self.mem, result.writes)
        self.frames_done = (self.frames_done + 1) & MASK32
        self.irq_status |= IRQ_FRAME
        self.results.append(result)
        return result

    def run_all(self):
        results = []
        while self.queue:
            result = self.run_next()
            if result is None:
                break
            results.append(result)
        return results

    def fail_next(self, code, pass_number, credits_taken=0):
        """Start the head frame and stop it with an AXI error or an abort."""
        entry, desc, check_code, _ = self.head()
        if check_code:
            raise RuntimeError("fail_next on a frame that fails its check")
        self.queue.pop(0)
        if desc["tick"]:
            self.count -= credits_taken
        self._settle_credits(desc, credits_taken)
        bit = IRQ_ABORT if code == ERR_ABORT else IRQ_ERROR
        self._report(code, FIELD_NONE, pass_number, entry["number"], bit)
        return entry["number"]

    def abort_idle(self):
        number = self.queue[0]["number"] if self.queue else self.next_number
        self.err_info = err_info(ERR_ABORT, FIELD_NONE, PASS_NONE, number)
        self.irq_status |= IRQ_ABORT
        self.queue = []

    def status_idle(self):
        """STATUS once every frame has ended."""
        block = 1 if self.irq_status & (IRQ_ERROR | IRQ_ABORT) else 0
        return (block << 2) | (len(self.queue) << 4) | (1 << 12)
