#!/usr/bin/env python3
"""Radar chain model self-test"""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import rdr_cycles  # noqa: E402
import rdr_float  # noqa: E402
import rdr_model as model  # noqa: E402

RESULTS = {"passed": 0, "failed": 0}


def check(name, condition, detail=""):
    if condition:
        RESULTS["passed"] += 1
        print("PASS %s" % name)
    else:
        RESULTS["failed"] += 1
        print("FAIL %s %s" % (name, detail))


def popcount(value):
    return bin(value).count("1")


# Tables

def test_tables():
    re, im = model.TWIDDLE_RE, model.TWIDDLE_IM
    check("twiddle W(0)", (re[0], im[0]) == (32767, 0))
    check("twiddle W(64)", (re[64], im[64]) == (0, -32768))
    check("twiddle W(128)", (re[128], im[128]) == (-32768, 0))
    check("twiddle W(192)", (re[192], im[192]) == (0, 32767))
    magnitude = np.sqrt(re.astype(float) ** 2 + im.astype(float) ** 2)
    check("twiddle magnitude", np.all(np.abs(magnitude - 32768) <= 1.5))
    check("twiddle symmetry", np.all(re[1:128] == -re[129:256]))
    frac = model.LOG_FRAC
    check("log2 fraction ends", frac[0] == 0 and frac[63] == 253 and np.all(np.diff(frac) > 0))


# Window, calibration and log2

def test_multiplies():
    counter = model.SatCounter()
    out_re, _ = model.window_multiply(np.array([3, -3, -32768, 32767, 1000]),
                                           np.zeros(5, dtype=np.int64),
                                           np.array([16384, 16384, 32768, 65535, 0]), counter)
    check("window rounding", list(out_re) == [2, -1, -32768, 32767, 0], str(out_re))
    check("window saturation count", counter.count == 1, str(counter.count))

    counter = model.SatCounter()
    re, im = model.calibrate(1000, 0, 0, 32767, counter)
    check("calibration by j", (int(re), int(im)) == (0, 1000), "%s %s" % (re, im))
    re, im = model.calibrate(-32768, -32768, -32768, 0, counter)
    check("calibration saturation", (int(re), int(im), counter.count) == (32767, 32767, 2))
    re, im = model.calibrate(-1, 1, 16384, 16384, model.SatCounter())
    check("calibration rounding", (int(re), int(im)) == (-1, 0), "%s %s" % (re, im))


def test_log2q():
    values = [0, 1, 2, 3, 96, 1 << 33, (1 << 34) - 1]
    expected = [0, 0, 256, 406, 1686, 8448, 8701]
    check("log2q hand values", list(model.log2q(values)) == expected, str(model.log2q(values)))
    x = np.array([5, 1000, 123456789, (1 << 31) + 12345], dtype=np.int64)
    exact = 256 * np.log2(x.astype(float))
    check("log2q within 6 units of 256 log2", np.all(np.abs(model.log2q(x) - exact) <= 6.0))
    check("map value saturates", list(model.map_value([8701, 0], 4, -20, 0)) == [127, -20]
          and list(model.map_value([8701, 0], 0, -9000, 1)) == [-299, -9000])


# FFT

def test_fft_hand():
    for log2m in range(3, 9):
        size = 1 << log2m
        zeros = np.zeros(size, dtype=np.int64)

        # impulse at position 0 gives a flat spectrum
        impulse = zeros.copy()
        impulse[0] = 1000
        re, im, sat = model.fft_bins(impulse, zeros, log2m, 0)
        check("impulse M=%d" % size, np.all(re == 1000) and np.all(im == 0) and sat == 0)

        # DC input lands in bin 0 only
        dc = np.full(size, 100, dtype=np.int64)
        re, im, sat = model.fft_bins(dc, zeros, log2m, 0)
        check("DC M=%d" % size, re[0] == 100 * size and np.all(re[1:] == 0) and np.all(im == 0))
        re, im, sat = model.fft_bins(dc * 300, zeros, log2m, 0xFF)
        check("DC scaled M=%d" % size, re[0] == 30000 and np.all(re[1:] == 0))

        # tone at a bin centre
        tone_bin = size // 4 + 1
        n = np.arange(size)
        tone = 8000 * np.exp(2j * np.pi * tone_bin * n / size)
        re, im, sat = model.fft_bins(np.round(tone.real), np.round(tone.imag), log2m, 0xFF)
        others = np.delete(np.hypot(re, im), tone_bin)
        check("tone M=%d" % size, abs(re[tone_bin] - 8000) <= log2m + 2
              and abs(im[tone_bin]) <= log2m + 2 and np.all(others <= log2m + 2),
              "bin %s %s, others %s" % (re[tone_bin], im[tone_bin], others.max()))

        # output position t holds bin bitrev(t)
        rng = np.random.default_rng(size)
        x_re = rng.integers(-2000, 2000, size)
        x_im = rng.integers(-2000, 2000, size)
        pos_re, pos_im, _ = model.fft_fixed(x_re, x_im, log2m, 0x55)
        bin_re, bin_im, _ = model.fft_bins(x_re, x_im, log2m, 0x55)
        order = model.bitrev_table(log2m)
        check("output order M=%d" % size, np.all(pos_re == bin_re[order])
              and np.all(pos_im == bin_im[order]))

    # saturating difference with scaling on
    re = np.zeros(8, dtype=np.int64)
    re[0], re[4] = 32767, -32768
    _, _, sat = model.fft_fixed(re, np.zeros(8, dtype=np.int64), 3, 0xFF)
    check("scaled butterfly saturation", sat == 1, str(sat))


def test_fft_accuracy():
    rng = np.random.default_rng(7)
    for log2m in range(3, 9):
        size = 1 << log2m
        worst = 0.0
        tested = 0
        for trial in range(300):
            amplitude = [32768, 16384, 4096][trial % 3]
            re = rng.integers(-amplitude, amplitude, size)
            im = rng.integers(-amplitude, amplitude, size)
            out_re, out_im, sat = model.fft_bins(re, im, log2m, 0xFF)
            if sat:
                continue
            exact = np.fft.fft(re + 1j * im) / size
            worst = max(worst, np.abs(out_re - exact.real).max(), np.abs(out_im - exact.imag).max())
            tested += 1
        check("FFT accuracy M=%d (%d transforms, worst %.2f, bound %d)"
              % (size, tested, worst, log2m + 2), tested > 100 and worst <= log2m + 2)

        # unscaled small inputs match the exact DFT closely
        re = rng.integers(-40, 40, (20, size))
        im = rng.integers(-40, 40, (20, size))
        out_re, out_im, sat = model.fft_bins(re, im, log2m, 0)
        exact = np.fft.fft(re + 1j * im, axis=1)
        error = max(np.abs(out_re - exact.real).max(), np.abs(out_im - exact.imag).max())
        check("FFT unscaled M=%d (worst %.2f)" % (size, error),
              sat == 0 and error <= 2 * size / 8 + 2)

        # batched transforms equal single ones
        batch = model.fft_fixed(re, im, log2m, 0x33)
        single = [model.fft_fixed(re[i], im[i], log2m, 0x33) for i in range(20)]
        check("FFT batch M=%d" % size, all(np.array_equal(batch[0][i], single[i][0])
                                            and np.array_equal(batch[1][i], single[i][1])
                                            for i in range(20))
              and batch[2] == sum(s[2] for s in single))


# CFAR

def test_cfar_hand():
    L = np.full((16, 16), 100, dtype=np.int64)
    L[:, 5] = 400
    _, detections, found = model.cfar(L, 2, 0, 1, 2, 200, 0, 256)
    check("CFAR Doppler spike", found == 16 and all(det[1:] == (5, 400, 300) for det in detections),
          str(detections[:3]))

    # the training windows wrap along Doppler
    L = np.full((4, 16), 100, dtype=np.int64)
    L[:, 0] = 400
    L[:, 14] = 300
    _, detections, found = model.cfar(L, 2, 0, 1, 2, 200, 0, 256)
    check("CFAR window across the Doppler wrap",
          detections == [(r, 0, 400, 250) for r in range(4)] and found == 4,
          str(detections[:3]))

    L = np.full((16, 16), 100, dtype=np.int64)
    L[0, 3] = 500
    L[15, 9] = 600
    L[1, 9] = 300
    flags, detections, found = model.cfar(L, 1, 1, 0, 2, 250, 0, 256)
    check("CFAR range edges", [(r, d) for r, d, _, _ in detections] == [(0, 3), (15, 9)]
          and flags.sum() == 2 and all(m == 0 for _, _, _, m in detections), str(detections))

    # the peak check along range ignores the missing neighbour at the edge
    L = np.full((16, 8), 0, dtype=np.int64)
    L[0, 2] = 50
    L[1, 2] = 40
    _, detections, _ = model.cfar(L, 1, 0, 0, 2, 10, 1, 256)
    check("CFAR peak at range edge", [(r, d) for r, d, _, _ in detections] == [(0, 2)],
          str(detections))

    # the Doppler peak check wraps
    L = np.zeros((8, 16), dtype=np.int64)
    L[3, 0] = 50
    L[3, 15] = 60
    _, detections, _ = model.cfar(L, 2, 0, 0, 2, 10, 1, 256)
    check("CFAR peak wraps along Doppler", [(r, d) for r, d, _, _ in detections] == [(3, 15)],
          str(detections))

    # MAXDET cuts the list but not FOUND
    L = np.zeros((8, 8), dtype=np.int64)
    _, detections, found = model.cfar(L, 3, 0, 0, 2, 0, 0, 5)
    check("CFAR MAXDET cut", found == 64 and [(r, d) for r, d, _, _ in detections]
          == [(0, 0), (0, 1), (0, 2), (0, 3), (0, 4)])


def test_cfar_against_float():
    rng = np.random.default_rng(11)
    failures = []
    trials = 0
    for direction in (1, 2, 3):
        for mode in (0, 1, 2):
            for peak in (0, 1):
                for guard, train in ((0, 2), (2, 4), (1, 8)):
                    L = rng.integers(0, 3000, (32, 32))
                    L[rng.integers(0, 32, 6), rng.integers(0, 32, 6)] += 2500
                    thresh = int(rng.integers(0, 900))
                    _, detections, found = model.cfar(L, direction, mode, guard, train, thresh,
                                                      peak, 4096)
                    fixed = set((r, d) for r, d, _, _ in detections)
                    strict = set(rdr_float.float_cfar(L.astype(float), direction, mode, guard, train,
                                                      thresh, peak))
                    loose = set(rdr_float.float_cfar(L.astype(float), direction, mode, guard, train,
                                                     thresh - 1, peak))
                    trials += 1
                    if not (strict <= fixed <= loose and found == len(fixed)):
                        failures.append((direction, mode, peak, guard, train))
    check("CFAR against float CFAR (%d maps)" % trials, not failures, str(failures[:3]))


# Descriptor check

def base_fields():
    return {"adc_addr": 0x1000, "chirp_pitch": 0x200, "chan_pitch": 0x100, "log2n": 6, "log2d": 4,
            "c": 2, "log2rb": 5, "cplx": 0, "log2na": 3, "rwin_addr": 0x8000, "dwin_addr": 0x8100,
            "map_addr": 0x9000, "pitch": 128, "det_addr": 0xA000, "maxdet": 16, "stat_addr": 0xB000,
            "dir": 3, "mode": 0, "g": 1, "tcode": 0}


def check_code(changes):
    fields = base_fields()
    fields.update(changes)
    return model.check_descriptor(model.decode_descriptor(model.encode_descriptor(fields)))


def test_descriptor_check():
    cases = [
        ({}, (0, 0xFF)),
        ({"log2n": 2}, (0x10, 0x0C)), ({"log2n": 9, "log2rb": 3}, (0x10, 0x0C)),
        ({"log2n": 8, "log2rb": 7}, (0, 0xFF)),
        ({"log2d": 2}, (0x11, 0x0C)), ({"log2d": 7}, (0x11, 0x0C)),
        ({"log2d": 6, "pitch": 512}, (0, 0xFF)),
        ({"c": 0}, (0x12, 0x0C)), ({"c": 5}, (0x12, 0x0C)), ({"c": 4}, (0, 0xFF)),
        ({"log2rb": 6}, (0x13, 0x0C)), ({"log2rb": 6, "cplx": 1}, (0, 0xFF)),
        ({"log2rb": 7, "cplx": 1}, (0x13, 0x0C)), ({"log2rb": 2}, (0x13, 0x0C)),
        ({"log2n": 7, "log2rb": 6, "log2d": 5, "c": 4, "pitch": 256}, (0, 0xFF)),
        ({"log2n": 8, "log2rb": 7, "log2d": 5, "c": 3, "pitch": 256}, (0x14, 0x0C)),
        ({"log2n": 8, "log2rb": 7, "log2d": 6, "c": 1, "pitch": 512}, (0x15, 0x0C)),
        ({"log2na": 2}, (0x16, 0x0C)), ({"log2na": 7}, (0x16, 0x0C)), ({"log2na": 6}, (0, 0xFF)),
        ({"chan_pitch": 0x104, "stat_addr": 0xB004}, (0x17, 0x08)),
        ({"stat_addr": 0xB001}, (0x17, 0x34)), ({"pitch": 132}, (0x17, 0x20)),
        ({"pitch": 120}, (0x18, 0x20)),
        ({"dir": 0}, (0x19, 0x28)), ({"mode": 3}, (0x19, 0x28)), ({"g": 5}, (0x19, 0x28)),
        ({"g": 4, "tcode": 0, "log2rb": 4, "log2d": 4}, (0, 0xFF)),
        ({"g": 2, "tcode": 0, "log2rb": 3, "dir": 1}, (0x1A, 0x28)),
        ({"g": 2, "tcode": 0, "log2rb": 3, "dir": 2}, (0, 0xFF)),
        ({"g": 2, "tcode": 1, "log2d": 3, "dir": 2, "pitch": 64}, (0x1A, 0x28)),
        ({"maxdet": 256}, (0, 0xFF)), ({"maxdet": 257}, (0x1B, 0x30)),
        ({"log2n": 2, "maxdet": 300, "dir": 0}, (0x10, 0x0C)),
    ]
    bad = [(changes, expected, check_code(changes)) for changes, expected in cases
           if check_code(changes) != expected]
    check("descriptor check codes (%d descriptors)" % len(cases), not bad, str(bad[:3]))


# Frame sequencing

def test_chain():
    chain = model.Chain(model.Memory())
    numbers = [chain.push(0x100), chain.push(0x200), chain.push(0x300)]
    check("push numbering", numbers == [0, 1, None] and chain.irq_status == model.IRQ_PUSH)
    chain.tick(3)
    chain.queue[0]["addr"] = 0
    desc_fields = base_fields()
    desc_fields.update({"tick": 1})
    chain.mem.write_words32(0, model.encode_descriptor(desc_fields))
    chain.fail_next(model.ERR_ABORT, model.PASS_RANGE, credits_taken=2)
    check("abort settles credits into debt", (chain.count, chain.debt) == (0, 13)
          and chain.queue == [] and chain.err_info == 0x0002FF03)
    chain.tick(14)
    check("ticks pay the debt first", (chain.count, chain.debt) == (1, 0))
    check("push refused while ABORT is set", chain.push(0x100) is None)
    chain.clear_irq(0xF)
    check("push taken after clearing", chain.push(0x100) == 2)
    chain.credit_clear()
    chain.tick(65536)
    check("credit overflow", chain.count == 65535 and chain.err_info & 0xFF == model.ERR_CREDIT_OVF
          and chain.irq_status & model.IRQ_ERROR and chain.queue == [])


# Synthetic targets against the floating-point chain

SYNTH_CONFIGS = [
    # N, D, C, RB, NA, complex, targets, RMASK, DMASK
    (64, 32, 4, 64, 16, 1, [(10, 5, 3), (40, 20, 12), (25, 29, 7)], 0xFF, 0x1C),
    (128, 16, 2, 64, 8, 0, [(12, 3, 1), (50, 11, 6)], 0xFF, 0x0C),
    (256, 16, 3, 128, 32, 1, [(100, 2, 20), (30, 9, 4), (70, 14, 30)], 0xFF, 0x0C),
    (32, 64, 1, 16, 8, 1, [(5, 40, 0), (11, 10, 0)], 0x1F, 0x3C),
]


def test_synthetic():
    for index, (n, d_count, c_count, rb, na, cplx, cells, rmask, dmask) in enumerate(SYNTH_CONFIGS):
        targets = [rdr_float.Target(r, d, b, 6000.0 / len(cells)) for r, d, b in cells]
        re, im = rdr_float.synth_adc(n, d_count, c_count, na, targets, 20.0, cplx, 100 + index)
        mem = model.Memory()
        chan_pitch = n * (4 if cplx else 2)
        chirp_pitch = c_count * chan_pitch
        for k in range(d_count):
            for c in range(c_count):
                addr = 0x100000 + k * chirp_pitch + c * chan_pitch
                if cplx:
                    pair = np.empty(2 * n, dtype=np.int64)
                    pair[0::2], pair[1::2] = re[c, k], im[c, k]
                    mem.write_int16(addr, pair)
                else:
                    mem.write_int16(addr, re[c, k])
        range_window = np.round(32768 * np.hanning(n + 2)[1:-1]).astype(np.int64)
        doppler_window = np.round(32768 * np.hanning(d_count + 2)[1:-1]).astype(np.int64)
        mem.write_int16(0x10000, range_window)
        mem.write_int16(0x11000, doppler_window)
        cal = [(32767, 0)] * 4
        fields = {"adc_addr": 0x100000, "chirp_pitch": chirp_pitch, "chan_pitch": chan_pitch,
                  "log2n": n.bit_length() - 1, "log2d": d_count.bit_length() - 1, "c": c_count,
                  "log2rb": rb.bit_length() - 1, "cplx": cplx, "log2na": na.bit_length() - 1,
                  "rwin_addr": 0x10000, "dwin_addr": 0x11000, "rmask": rmask, "dmask": dmask,
                  "amask": 0, "map_addr": 0x20000, "pitch": 8 * d_count, "shift": 4,
                  "thresh": 256 * 6, "dir": 3, "mode": 0, "g": 1, "tcode": 1, "peak": 1,
                  "det_addr": 0x40000, "maxdet": 256, "stat_addr": 0x50000,
                  "cal0": 0x7FFF, "cal1": 0x7FFF, "cal2": 0x7FFF, "cal3": 0x7FFF}
        desc = model.decode_descriptor(model.encode_descriptor(fields))
        result = model.run_frame(desc, mem)
        name = "synthetic frame %d (N %d D %d C %d NA %d)" % (index, n, d_count, c_count, na)

        # every target found at its cell and angle bin within one bin
        missing = []
        for r, d, b in rdr_float.expected_cells(targets, d_count, na):
            hit = [det for det in result.detections
                   if rdr_float.near(det["r"], r) and rdr_float.near(det["d"], d, d_count)
                   and rdr_float.near(det["angle"], b, na)]
            if not hit:
                missing.append((r, d, b))
        cells_found = [(x["r"], x["d"], x["angle"]) for x in result.detections]
        check(name + ": targets detected", not missing and result.sat == 0,
              "missing %s, sat %d, found %s" % (missing, result.sat, cells_found))

        # fixed-point log map against the floating-point one at the target cells
        spectrum, float_map = rdr_float.float_frame(re, im, range_window, doppler_window, rb)
        shift = 2 * 256 * (popcount(rmask & (n - 1)) + popcount(dmask & (d_count - 1)))
        offsets = [int(result.log_power[r, d]) - (float_map[r, d] - shift) for r, d, _ in cells]
        check(name + ": log power within 8 units of float", max(abs(o) for o in offsets) <= 8,
              str(offsets))

        # the float chain finds the same targets with its own CFAR and angle FFT
        float_cells = rdr_float.float_cfar(float_map, 3, 0, 1, 4, 256 * 6, 1)
        float_ok = True
        for r, d, b in cells:
            seen = any(rdr_float.near(fr, r) and rdr_float.near(fd, d, d_count)
                       for fr, fd in float_cells)
            angle = rdr_float.float_angle(spectrum, r, d, na, cal)
            float_ok = float_ok and seen and rdr_float.near(angle, b, na)
        check(name + ": float chain agrees", float_ok)


# Cycle model

def test_cycles():
    fields = base_fields()
    fields.update({"log2n": 6, "log2rb": 6, "cplx": 1, "log2d": 5, "c": 4, "g": 2, "tcode": 2,
                   "pitch": 256, "log2na": 3})
    desc = model.decode_descriptor(model.encode_descriptor(fields))
    few = rdr_cycles.predict(desc, [(10, 3), (20, 7)])
    full = rdr_cycles.predict(desc, [(r, d) for r in range(8) for d in range(32)])
    check("reference frame within 32,768 cycles (model %d)" % few.cfar_end, few.cfar_end <= 32768)
    tail = 8 + rdr_cycles.fft_latency(8) + rdr_cycles.AXI_LATENCY
    check("angle pass NA per record plus one tail (model %d)" % (full.angle_end - full.cfar_end),
          full.angle_end <= max(full.cfar_end, full.cfar_end - 32 * 8 + 256 * 8 + tail))
    slow = rdr_cycles.predict(desc, [], tick_times=[(k + 1) * 2000 for k in range(32)])
    check("range pass follows slow ticks", slow.range_end > 32 * 2000)


def main():
    tests = [test_tables, test_multiplies, test_log2q, test_fft_hand, test_fft_accuracy,
             test_cfar_hand, test_cfar_against_float, test_descriptor_check, test_chain,
             test_synthetic, test_cycles]
    for test in tests:
        print("== %s" % test.__name__)
        test()
    print("%d passed, %d failed" % (RESULTS["passed"], RESULTS["failed"]))
    return 1 if RESULTS["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
