#!/usr/bin/env python3
# Reference model self-test

import json
import os
import shutil
import subprocess
import sys
import tempfile

import numpy as np

# Keep the source tree free of bytecode caches
sys.dont_write_bytecode = True
HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

from wf_layer import (OP_CONV, OP_DWCONV, OP_FC, Layer, check_layer, pack_pixels,  # noqa: E402
                      requantize, run_layer, unpack_pixels)
from wf_naive import naive_counts, naive_layer, requantize_one  # noqa: E402
from wf_schedule import build_schedule  # noqa: E402
from wf_terms import naf_digits, term_counts  # noqa: E402

RANDOM_LAYERS = 60
SEED = 7

results = {"passed": 0, "failed": 0}


def report(name, ok, detail=""):
    results["passed" if ok else "failed"] += 1
    print(f"  {'pass' if ok else 'FAIL'}  {name}{': ' + detail if detail else ''}")


def scale_from_bits(bits):
    return np.array([bits], dtype=np.uint32).view(np.float32)[0]


# Terms

def test_terms():
    print("NAF recoding")
    worst8 = worst16 = 0
    bad = []
    for value in range(-32768, 32768):
        digits = naf_digits(value)
        exps = sorted(e for _, e in digits)
        ok = sum(s << e for s, e in digits) == value
        ok &= all(b - a >= 2 for a, b in zip(exps, exps[1:]))
        ok &= all(0 <= e <= 15 for e in exps)
        if not ok:
            bad.append(value)
        if -128 <= value < 128:
            worst8 = max(worst8, len(digits))
        worst16 = max(worst16, len(digits))
    report("every INT16 value sums back, non-adjacent, exponents 0 to 15", not bad,
           f"{len(bad)} bad" if bad else "")
    report("worst case 4 terms for INT8 and 8 for INT16", (worst8, worst16) == (4, 8),
           f"{worst8}, {worst16}")
    values = [85, 0x5555, -128, -32768, 0]
    counts = [int(c) for c in term_counts(values)]
    report("term counts of 85, 0x5555, -128, -32768, 0", counts == [4, 8, 1, 1, 0], str(counts))
    table = term_counts(np.arange(-32768, 32768))
    direct = np.array([len(naf_digits(v)) for v in range(-32768, 32768)])
    report("count table matches the digits", np.array_equal(table, direct))


# Requantization

def test_requantize(rng):
    print("Requantization")
    r1a = requantize(np.array([3]), np.array([0]), scale_from_bits(0x3F555556), False, False)
    report("R1 scale 0x3F555556 with 3 gives 2", int(r1a[0]) == 2, str(int(r1a[0])))
    scale = np.float32(14850953 * 2.0 ** -32)
    r1b = requantize(np.array([12000]), np.array([2]), scale, False, False)
    report("R1 scale 14850953 x 2^-32 with 12002 gives 42", int(r1b[0]) == 42, str(int(r1b[0])))

    # Compare random scales, ties and wrap-around with the scalar reference
    count = 20000
    acc = rng.integers(-(1 << 31), 1 << 31, size=count)
    acc[:2000] = rng.integers(-300, 300, size=2000)
    bias = rng.integers(-(1 << 31), 1 << 31, size=count)
    bias[:4000] = rng.integers(-5, 5, size=4000)
    bits = rng.integers(0x2E000000, 0x3F800000, size=count).astype(np.uint32)
    bits[:1000] = 0x3F000000
    bits[1000:1100] = rng.integers(0, 0x00800000, size=100)
    scales = bits.view(np.float32)
    mismatch = 0
    for out16 in (False, True):
        for relu in (False, True):
            ours = requantize(acc, bias, scales, out16, relu)
            ref = [requantize_one(int(a), int(b), float(s), out16, relu)
                   for a, b, s in zip(acc, bias, scales)]
            mismatch += int(np.count_nonzero(ours != np.array(ref)))
    report("20,000 random values in 4 modes against Python FP32 rounding", mismatch == 0,
           f"{mismatch} differ")
    halves = requantize(np.arange(-6, 7), np.zeros(13, dtype=np.int64), np.float32(0.5),
                        False, False)
    report("ties round to even", list(halves) == [-3, -2, -2, -2, -1, 0, 0, 0, 1, 2, 2, 2, 3],
           str([int(v) for v in halves]))


# Random layers

def random_layer(rng):
    op = int(rng.choice([OP_CONV, OP_CONV, OP_DWCONV, OP_FC]))
    layer = Layer(op=op, act16=bool(rng.integers(2)), wgt16=bool(rng.integers(2)),
                  out16=bool(rng.integers(2)), relu=bool(rng.integers(2)))
    if op == OP_FC:
        layer.kh = layer.kw = 1
        layer.in_w = layer.in_h = 1
        layer.in_c = int(rng.integers(1, 160))
        layer.out_c = int(rng.integers(1, 20))
        layer.padt = layer.padb = layer.padl = layer.padr = 0
    else:
        layer.kh, layer.kw = int(rng.integers(1, 6)), int(rng.integers(1, 6))
        layer.stride2 = bool(rng.integers(2))
        layer.padt, layer.padb, layer.padl, layer.padr = (int(v) for v in rng.integers(0, 4, 4))
        layer.in_h = int(rng.integers(max(1, layer.kh - layer.padt - layer.padb), 12))
        layer.in_w = int(rng.integers(max(1, layer.kw - layer.padl - layer.padr), 20))
        layer.in_c = int(rng.integers(1, 40 if op == OP_CONV else 24))
        layer.out_c = layer.in_c if op == OP_DWCONV else int(rng.integers(1, 20))
        layer.pool = bool(rng.integers(2)) and layer.out_h >= 2 and layer.out_w >= 2
        layer.t = 2 * int(rng.integers(1, layer.out_h // 2 + 2))
        layer.tg = int(rng.integers(1, layer.ngroups + 1))
    top_a = 32768 if layer.act16 else 128
    top_w = 32768 if layer.wgt16 else 128
    shape = (layer.in_c,) if op == OP_FC else (layer.in_h, layer.in_w, layer.in_c)
    inputs = rng.integers(-top_a, top_a, size=shape)
    inputs[rng.random(shape) < 0.3] = 0
    inputs[rng.random(shape) < 0.05] = -top_a
    if op == OP_DWCONV:
        wshape = (layer.out_c, layer.kh, layer.kw)
    elif op == OP_FC:
        wshape = (layer.out_c, layer.in_c)
    else:
        wshape = (layer.out_c, layer.kh, layer.kw, layer.in_c)
    weights = rng.integers(-top_w, top_w, size=wshape)
    weights[rng.random(wshape) < 0.3] = 0
    weights[rng.random(wshape) < 0.05] = 0x5555 if layer.wgt16 else 85
    layer.weights = weights
    layer.bias = rng.integers(-(1 << 20), 1 << 20, size=layer.out_c)
    layer.scale = (2.0 ** rng.uniform(-22, -6, size=layer.out_c)).astype(np.float32)
    return layer, inputs


def test_layers(rng):
    print(f"Random layers against the naive reference ({RANDOM_LAYERS})")
    for index in range(RANDOM_LAYERS):
        layer, inputs = random_layer(rng)
        source = inputs.reshape(1, 1, -1) if layer.op == OP_FC else inputs
        ours = run_layer(layer, source)
        ref = np.array(naive_layer(layer, source), dtype=np.int64).reshape(ours.shape)
        schedule = build_schedule(layer, source)
        counts = (schedule.steps, schedule.stepping, schedule.total_pairs)
        naive = naive_counts(layer, source)
        kind = {OP_CONV: "conv", OP_DWCONV: "dw", OP_FC: "fc"}[layer.op]
        name = (f"{index:02} {kind} {layer.kh}x{layer.kw} s{layer.stride} "
                f"{layer.in_h}x{layer.in_w}x{layer.in_c}->{layer.out_c} "
                f"a{16 if layer.act16 else 8} w{16 if layer.wgt16 else 8} "
                f"o{16 if layer.out16 else 8}{' pool' if layer.pool else ''}")
        same = np.array_equal(ours, ref)
        report(name, same and counts == naive,
               "" if same and counts == naive else f"outputs {'ok' if same else 'differ'}, "
               f"steps/L/pairs {counts} vs {naive}")


def test_packing(rng):
    print("Packing")
    ok = True
    for wide in (False, True):
        top = 32768 if wide else 128
        values = rng.integers(-top, top, size=(3, 5, 11))
        words = pack_pixels(values, wide)
        ok &= np.array_equal(unpack_pixels(words, 11, wide), values)
        ok &= words.shape[-1] == (3 if wide else 2)
    word = int(pack_pixels(np.array([[[1, -2, 3]]]), False)[0, 0, 0])
    ok &= word == 0x03FE01
    report("pixel words round trip, channel 0 in the low byte", ok)


def test_checks():
    print("Descriptor check")

    def base():
        return Layer(in_w=8, in_h=8, in_c=8, out_c=8, padt=1, padb=1, padl=1, padr=1, t=8, tg=1,
                     in_pitch=8, out_pitch=8, out_pix=1, in_addr=0x1000, w_addr=0x2000,
                     out_addr=0x3000)

    cases = [
        ("valid layer", {}, 0x00),
        ("OP 3", {"op": 3}, 0x10),
        ("kernel height 0", {"kh": 0}, 0x11),
        ("IN_C 0", {"in_c": 0}, 0x12),
        ("IN_PITCH one short", {"in_pitch": 7}, 0x12),
        ("T odd", {"t": 3}, 0x13),
        ("input rows at 192 words", {"in_h": 200, "t": 190, "out_addr": 0x100000}, 0x00),
        ("input rows at 194 words", {"in_h": 200, "t": 192, "out_addr": 0x100000}, 0x13),
        ("same slot twice", {"out_a": 0}, 0x14),
        ("output overlaps input", {"out_addr": 0x1100}, 0x15),
        ("CASIN on the first layer", {"casin": True, "in_pitch": 0}, 0x16),
        ("unaligned weights", {"w_addr": 0x2004}, 0x17),
        ("weights over 2048 words", {"in_c": 128, "out_c": 16, "tg": 2, "in_pitch": 128,
                                     "out_pitch": 16, "out_pix": 2}, 0x18),
        ("weights at 2048 words", {"in_c": 112, "out_c": 16, "tg": 1, "in_pitch": 112,
                                   "out_pitch": 16, "out_pix": 2, "t": 2}, 0x00),
    ]
    for name, fields, code in cases:
        layer = base()
        for key, value in fields.items():
            setattr(layer, key, value)
        got = check_layer(layer)
        report(f"{name} gives {code:#04x}", got == code, f"got {got:#04x}")

    # Fully connected layers ignore T, TG, IN_B, IN_DBL, OUT_B and OUT_DBL
    def fully_connected():
        return Layer(op=OP_FC, kh=1, kw=1, in_w=1, in_h=1, in_c=40, out_c=8, t=0, tg=0,
                     in_a=1, in_b=0, out_a=0, out_b=0, in_pitch=5, out_pitch=1, out_pix=1,
                     in_addr=0x1000, w_addr=0x2000, out_addr=0x3000)

    tiles = [
        ("LTILE 10010000", {"out_dbl": True}, True, 0x00),
        ("LTILE 00150000", {"in_b": 1, "in_dbl": True}, True, 0x00),
        ("LTILE 14110000", {"in_dbl": True, "out_b": 1, "out_dbl": True}, True, 0x00),
        ("T odd, TG 255, second slots equal", {"t": 0x2B, "tg": 0xFF, "in_b": 1,
                                               "in_dbl": True, "out_dbl": True}, True, 0x00),
        ("CASOUT with OUT_DBL", {"casout": True, "out_b": 2, "out_dbl": True}, False, 0x00),
        ("IN_A equal to OUT_A", {"out_a": 1}, True, 0x14),
    ]
    for name, fields, last, code in tiles:
        layer = fully_connected()
        for key, value in fields.items():
            setattr(layer, key, value)
        got = check_layer(layer, last=last)
        report(f"fully connected, {name} gives {code:#04x}", got == code, f"got {got:#04x}")
    layer = base()
    layer.casout, layer.out_dbl = True, True
    got = check_layer(layer, last=False)
    report("convolution CASOUT with OUT_DBL gives 0x16", got == 0x16, f"got {got:#04x}")


def test_gesture():
    print("Gesture network and random layers against onnxruntime")
    try:
        import onnxruntime  # noqa: F401
        import onnx  # noqa: F401
    except ImportError as error:
        report("onnx and onnxruntime import", False, str(error))
        return
    from gesture_net import compare, compare_random
    failed = compare(verbose=True)
    report("every layer of every stream frame bit-exact against onnxruntime", failed == 0,
           f"{failed} layers differ")
    failed = compare_random(verbose=True)
    report("40 random INT8 layers bit-exact against onnxruntime", failed == 0,
           f"{failed} layers differ")


def fake_run(case_dir, out_dir, corrupt=None):
    """Write the logs of an ideal run of a case, optionally with one fault."""
    with open(os.path.join(case_dir, "expect.json")) as handle:
        expect = json.load(handle)
    lines = []
    cycle = 100
    for addr, sequence in expect["writes"].items():
        for data in sequence.split(","):
            lines.append(f"{cycle} {addr} {data} 0")
            cycle += 1
    for record in expect["layers"]:
        desc = int(record["desc"], 16)
        words = [record["code"] | record["total"] << 32,
                 record["stepping"] | record["dma_wait"] << 32,
                 record["post_wait"] | record["steps"] << 32, record["pairs"]]
        if corrupt == "pairs":
            words[3] += 1
        if corrupt == "total":
            words[0] = record["code"] | int(record["total"] * 1.05) << 32
        lines.extend(f"{cycle} {desc + 32 + 8 * k:x} {w:016x} 0" for k, w in enumerate(words))
    if corrupt == "data":
        parts = lines[3].split()
        parts[2] = f"{int(parts[2], 16) ^ 0x100:016x}"
        lines[3] = " ".join(parts)
    if corrupt == "missing":
        del lines[0]
    if corrupt == "twice":
        lines.append(lines[0])
    if corrupt == "stray":
        lines.append(f"{cycle} 7ff000 0 0")
    with open(os.path.join(out_dir, "writes.log"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(out_dir, "reads.log"), "w") as handle:
        first = expect["may_read"][0][0]
        length = 3 if corrupt != "burst" else 16
        handle.write(f"10 {first} {length}\n")
    with open(os.path.join(out_dir, "tb.log"), "w") as handle:
        handle.write("TEST FAILED: watchdog\n" if corrupt == "tb" else "TEST PASSED\n")


def test_checker():
    print("Case checker on ideal and faulty runs")
    import gen_cases
    work = tempfile.mkdtemp(prefix="wf_selftest_")
    try:
        case_dir = gen_cases.CASES["conv3x3_s1_pad1_int8"][0]().write(work)
        for corrupt in (None, "data", "missing", "twice", "stray", "pairs", "total", "burst",
                        "tb"):
            out = os.path.join(work, f"run_{corrupt}")
            os.makedirs(out)
            fake_run(case_dir, out, corrupt)
            run = subprocess.run([sys.executable, os.path.join(HERE, "check_case.py"), case_dir,
                                  out], capture_output=True, text=True)
            rc = run.returncode

            # A cycle miss is a missed target, reported without failing the case
            if corrupt == "total":
                report("checker reports a missed TOTAL target",
                       rc == 0 and "TARGET MISSED" in run.stdout, f"exit {rc}")
                continue
            want = 0 if corrupt is None else 1
            report(f"checker {'passes an ideal run' if corrupt is None else 'fails on ' + corrupt}",
                   rc == want, f"exit {rc}")
    finally:
        shutil.rmtree(work)


def test_cycle_model():
    print("Cycle model")
    import gen_cases
    from wf_cycles import JobModel, Latencies
    c = gen_cases.CASES["conv3x3_s1_pad1_int8"][0]()
    record = c.layer_records[0]
    report("TOTAL covers STEPPING and DMA_WAIT",
           record["total"] >= record["stepping"] + record["dma_wait"] - 1,
           f"{record['total']} {record['stepping']} {record['dma_wait']}")
    job = c.jobs[0]
    slow = JobModel([job], Latencies(axi_latency=200)).run()[0]
    report("a longer memory latency lengthens the layer", slow.total > record["total"],
           f"{record['total']} -> {slow.total:.0f}")

    # Overlap the loads of a layer of many row tiles with its compute
    c = gen_cases.CASES["multi_tile_dbl"][0]()
    job = c.jobs[0]
    result = JobModel([job]).run()[0]
    report("a layer of many row tiles waits for less than a tenth of its cycles",
           result.dma_wait < 0.1 * result.total, f"{result.dma_wait:.0f} of {result.total:.0f}")


def test_cycle_fuzz(rng):
    print("Cycle model on random jobs")
    import gen_cases
    from wf_cycles import JobModel
    failures = []
    trials = 100
    for trial in range(trials):
        addr = 0x100000
        layers, schedules = [], []
        for _ in range(int(rng.integers(1, 4))):
            for _ in range(50):
                layer, inputs = random_layer(rng)
                layer.in_pitch = layer.in_w * layer.in_wpp
                layer.out_pix = layer.out_wpp
                layer.out_pitch = layer.st_w * layer.out_pix
                if layer.op != OP_FC:
                    if rng.integers(2):
                        layer.t = gen_cases.fit_tile_rows(layer)
                    layer.tg = max(1, min(layer.tg, 2048 // layer.group_words))
                    layer.in_dbl, layer.out_dbl = bool(rng.integers(2)), bool(rng.integers(2))
                layer.in_a, layer.in_b, layer.out_a, layer.out_b = 0, 1, 2, 3
                layer.in_addr = addr
                addr += 8 * layer.in_h * layer.in_pitch + 64
                layer.w_addr = addr
                addr += 8 * layer.ngroups * layer.group_words + 64
                layer.out_addr = addr
                addr += 8 * layer.st_h * layer.out_pitch + 64
                if check_layer(layer) == 0:
                    break
            else:
                continue
            source = inputs.reshape(1, 1, -1) if layer.op == OP_FC else inputs
            layers.append(layer)
            schedules.append(build_schedule(layer, source))
        if not layers:
            continue
        try:
            results = JobModel([{"desc_addr": addr, "layers": layers,
                                 "schedules": schedules}]).run()
            if any(r.total <= 0 or r.dma_wait < 0 or r.post_wait < 0 for r in results):
                failures.append(f"trial {trial}: negative or empty cycle count")
        except (RecursionError, IndexError, KeyError, ValueError, TypeError) as error:
            failures.append(f"trial {trial}: {type(error).__name__} {error}")
    report(f"{trials} random jobs finish with sane counts",
           not failures, failures[0] if failures else "")


def test_committed_cases():
    print("Committed cases match the generator")
    import filecmp
    import gen_cases
    committed = os.path.join(HERE, "..", "tests", "cases")
    work = tempfile.mkdtemp(prefix="wf_cases_")
    try:
        for name, (function, is_committed) in sorted(gen_cases.CASES.items()):
            if not is_committed:
                continue
            fresh = function().write(work)
            stored = os.path.join(committed, name)
            files = ("case.txt", "mem.hex", "expect.json", "jobs.txt")
            same = os.path.isdir(stored) and all(
                filecmp.cmp(os.path.join(fresh, f), os.path.join(stored, f), shallow=False)
                for f in files if os.path.exists(os.path.join(stored, f)))
            same &= all(os.path.exists(os.path.join(stored, f)) for f in files)
            report(f"{name} is up to date", same)
    finally:
        shutil.rmtree(work)


def main():
    rng = np.random.default_rng(SEED)
    test_terms()
    test_requantize(rng)
    test_packing(rng)
    test_checks()
    test_layers(rng)
    test_gesture()
    test_checker()
    test_cycle_model()
    test_cycle_fuzz(rng)
    test_committed_cases()
    print(f"{results['passed']} passed, {results['failed']} failed")
    return 1 if results["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
