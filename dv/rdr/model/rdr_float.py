"""Radar chain floating-point check"""

import numpy as np


class Target:
    """A point target at a range bin, Doppler bin and angle bin."""

    def __init__(self, range_bin, doppler_bin, angle_bin, amplitude):
        self.range_bin = range_bin
        self.doppler_bin = doppler_bin
        self.angle_bin = angle_bin
        self.amplitude = amplitude

    def __repr__(self):
        return "Target(r=%s, d=%s, b=%s, a=%s)" % (self.range_bin, self.doppler_bin,
                                                 self.angle_bin, self.amplitude)


def synth_adc(n, d_count, c_count, na, targets, noise, cplx, seed, full_scale=False):
    """ADC samples of point targets with Gaussian noise, quantized to INT16.

    Returns (re, im) int64 arrays indexed [c, k, n]; im is 0 for real input.
    A target at range bin r, Doppler bin d and angle bin b is a tone of r
    cycles per chirp, d cycles per frame and b / na cycles per channel.
    """
    rng = np.random.default_rng(seed)
    samples = np.arange(n)[None, None, :]
    chirps = np.arange(d_count)[None, :, None]
    channels = np.arange(c_count)[:, None, None]
    signal = np.zeros((c_count, d_count, n), dtype=np.complex128)
    for target in targets:
        phase = 2 * np.pi * (target.range_bin * samples / n
                             + target.doppler_bin * chirps / d_count
                             + target.angle_bin * channels / na)
        start = rng.uniform(0, 2 * np.pi)
        signal = signal + target.amplitude * np.exp(1j * (phase + start))
    signal = signal + noise * (rng.standard_normal(signal.shape)
                               + 1j * rng.standard_normal(signal.shape))
    if full_scale:
        signal = signal + 40000 * np.exp(2j * np.pi * rng.uniform(size=signal.shape))
    re = np.clip(np.round(signal.real), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(signal.imag), -32768, 32767).astype(np.int64)
    if not cplx:
        im = np.zeros_like(re)
    return re, im


def log_units(power):
    """Log power in the chain's units, 256 per octave, as floats."""
    return 256.0 * np.log2(np.maximum(power, 1.0))


def float_frame(adc_re, adc_im, range_window, doppler_window, rb):
    """Floating-point range and Doppler FFTs and log power.

    Returns (spectrum[c, d, r] complex, log power L[r, d]) with the windows
    taken as gains (entry / 32768) and the transforms unscaled.
    """
    x = (adc_re + 1j * adc_im) * (np.asarray(range_window) / 32768.0)[None, None, :]
    range_spec = np.fft.fft(x, axis=2)[:, :, :rb]
    y = range_spec * (np.asarray(doppler_window) / 32768.0)[None, :, None]
    spectrum = np.fft.fft(y, axis=1)
    power = (np.abs(spectrum) ** 2).sum(axis=0)
    return spectrum, log_units(power.T)


def float_angle(spectrum, r, d, na, cal):
    values = np.zeros(na, dtype=np.complex128)
    for c in range(spectrum.shape[0]):
        values[c] = spectrum[c, d, r] * complex(cal[c][0], cal[c][1]) / 32768.0
    return int(np.argmax(np.abs(np.fft.fft(values)) ** 2))


def float_cfar(L, direction, mode, guard, train, thresh, peak):
    """Loop-by-loop CFAR on a float log map L[r, d]; returns detected cells."""
    rb, d_count = L.shape

    def noise(line, j, wrap):
        n = len(line)
        lag = [j - guard - train + i for i in range(train)]
        lead = [j + guard + 1 + i for i in range(train)]
        if wrap:
            lag_ok = lead_ok = True
            lag = [p % n for p in lag]
            lead = [p % n for p in lead]
        else:
            lag_ok = lag[0] >= 0
            lead_ok = lead[-1] < n
        mean_lag = sum(line[p] for p in lag) / train if lag_ok else None
        mean_lead = sum(line[p] for p in lead) / train if lead_ok else None
        if lag_ok and lead_ok:
            if mode == 0:
                return (mean_lag + mean_lead) / 2
            if mode == 1:
                return max(mean_lag, mean_lead)
            return min(mean_lag, mean_lead)
        return mean_lag if lag_ok else mean_lead

    def passes(line, j, wrap):
        if line[j] < noise(line, j, wrap) + thresh:
            return False
        if peak:
            n = len(line)
            for p in (j - 1, j + 1):
                if wrap:
                    p %= n
                elif p < 0 or p >= n:
                    continue
                if line[j] < line[p]:
                    return False
        return True

    cells = []
    for r in range(rb):
        for d in range(d_count):
            ok_range = passes(L[:, d], r, False) if direction & 1 else True
            ok_doppler = passes(L[r, :], d, True) if direction & 2 else True
            if ok_range and ok_doppler:
                cells.append((r, d))
    return cells


def expected_cells(targets, d_count, na):
    """(r, d, angle bin) where each target should be found."""
    return [(int(round(t.range_bin)), int(round(t.doppler_bin)) % d_count,
             int(round(t.angle_bin)) % na) for t in targets]


def near(a, b, size=None):
    diff = abs(a - b)
    if size:
        diff = min(diff, size - diff)
    return diff <= 1
