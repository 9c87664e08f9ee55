#!/usr/bin/env python3
# Test case checker

import json
import os
import re
import sys

NUMBER = re.compile(r"(?:0x)?[0-9a-fA-F_]+$")
RESP_NAMES = {"OKAY": 0, "EXOKAY": 1, "SLVERR": 2, "DECERR": 3}


def parse_number(token, base):
    token = token.split("=", 1)[-1].strip(",;")
    if token.lower().startswith("0x"):
        return int(token[2:].replace("_", ""), 16)
    return int(token.replace("_", ""), base)


def numeric_fields(line):
    fields = [t for t in re.split(r"[\s,]+", line.strip()) if t]
    return [t for t in fields if NUMBER.match(t.split("=", 1)[-1].strip(",;"))]


def read_writes(path):
    """Return (cycle, byte address, data, bresp) for every line of writes.log."""
    beats = []
    with open(path) as handle:
        for line in handle:
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            fields = numeric_fields(line)
            if len(fields) < 3:
                raise ValueError(f"bad writes.log line: {line.strip()}")
            words = line.split()
            if len(fields) > 3:
                bresp = parse_number(fields[3], 16)
            else:
                bresp = RESP_NAMES.get(words[-1].upper(), 0) if len(words) > 3 else 0
            beats.append((parse_number(fields[0], 10), parse_number(fields[1], 16),
                          parse_number(fields[2], 16), bresp))
    return beats


def read_reads(path):
    """Return (cycle, byte address, AxLEN) for every line of reads.log."""
    bursts = []
    with open(path) as handle:
        for line in handle:
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            fields = numeric_fields(line)
            if len(fields) < 3:
                raise ValueError(f"bad reads.log line: {line.strip()}")
            bursts.append((parse_number(fields[0], 10), parse_number(fields[1], 16),
                           parse_number(fields[2], 16)))
    return bursts


def in_ranges(addr, ranges):
    return any(lo <= addr < hi for lo, hi in ranges)


def check(case_dir, out_dir):
    failures = []
    notes = []
    with open(os.path.join(case_dir, "expect.json")) as handle:
        expect = json.load(handle)
    name = expect["name"]
    print(f"check {name}: case {case_dir}, run {out_dir}")

    # Read the testbench verdict
    log_path = os.path.join(out_dir, "tb.log")
    if not os.path.exists(log_path):
        failures.append("tb.log missing")
    else:
        with open(log_path) as handle:
            log = handle.read()
        if "TEST FAILED" in log:
            line = next(x for x in log.splitlines() if "TEST FAILED" in x)
            failures.append(f"testbench: {line.strip()}")
        elif "TEST PASSED" not in log:
            failures.append("testbench did not report TEST PASSED")

    # Collect the writes per address
    write_path = os.path.join(out_dir, "writes.log")
    observed = {}
    if os.path.exists(write_path):
        for cycle, addr, data, bresp in read_writes(write_path):
            if addr & 7:
                failures.append(f"unaligned write address {addr:x} at cycle {cycle}")
            observed.setdefault(addr & ~7, []).append((cycle, data, bresp))
    else:
        failures.append("writes.log missing")
    print(f"  {sum(len(v) for v in observed.values())} write beats at {len(observed)} addresses")

    # Compare the output words
    expected = {int(a, 16): [int(d, 16) for d in v.split(",")]
                for a, v in expect["writes"].items()}
    wrong = 0
    for addr, sequence in expected.items():
        seen = [data for _, data, _ in observed.get(addr, [])]
        if seen != sequence:
            wrong += 1
            if wrong <= 5:
                got = ",".join(f"{d:016x}" for d in seen) or "nothing"
                want = ",".join(f"{d:016x}" for d in sequence)
                failures.append(f"word {addr:x}: wrote {got}, expected {want}")
    if wrong > 5:
        failures.append(f"{wrong} output words wrong in all")
    print(f"  {len(expected) - wrong} of {len(expected)} output words exact")

    # Check the status records
    tolerance = expect.get("total_tolerance")
    after_error = {int(d, 16) for d in expect.get("records_after_error", [])}
    by_desc = {}
    for record in expect["layers"]:
        by_desc.setdefault(int(record["desc"], 16), []).append(record)
    status_addrs = set()
    print("  layer  shape                          steps  pairs  TOTAL(model)  STEPPING  "
          "DMA_WAIT  POST_WAIT")
    for desc, records in by_desc.items():
        words = []
        for k in range(4):
            status_addrs.add(desc + 32 + 8 * k)
            words.append([data for _, data, _ in observed.get(desc + 32 + 8 * k, [])])
        # A record after a failing layer is written only if its address went out before the
        # error response, which the testbench judges
        if desc in after_error and all(len(w) == 0 for w in words):
            print(f"  record at {desc + 32:x} not written, as the testbench allowed")
            continue
        if any(len(w) != len(records) for w in words):
            failures.append(f"status at {desc + 32:x}: written "
                            f"{[len(w) for w in words]} times, expected {len(records)}")
            continue
        for n, record in enumerate(records):
            w0, w1, w2, w3 = (words[k][n] for k in range(4))
            code, total = w0 & 0xFFFFFFFF, w0 >> 32
            stepping, dma_wait = w1 & 0xFFFFFFFF, w1 >> 32
            post_wait, steps = w2 & 0xFFFFFFFF, w2 >> 32
            pairs = w3
            label = f"{record['job']}.{record['layer']}"
            print(f"  {label:5}  {record['shape']:30} {steps:6} {pairs:6}  "
                  f"{total}({record['total']})  {stepping}({record['stepping']})  "
                  f"{dma_wait}({record['dma_wait']})  {post_wait}({record['post_wait']})")
            if code != record["code"]:
                failures.append(f"layer {label}: CODE {code:#x}, expected {record['code']:#x}")
            if steps != record["steps"]:
                failures.append(f"layer {label}: STEPS {steps}, expected {record['steps']}")
            if pairs != record["pairs"]:
                failures.append(f"layer {label}: PAIRS {pairs}, expected {record['pairs']}")
            if stepping != record["stepping"]:
                failures.append(f"layer {label}: STEPPING {stepping}, "
                                f"expected {record['stepping']}")
            # Report a cycle miss as a missed target, which make targets tallies
            if tolerance is not None and record["total"]:
                error = abs(total - record["total"]) / record["total"]
                if error > tolerance:
                    notes.append(f"TARGET MISSED: layer {label}: TOTAL {total} is "
                                 f"{100 * error:.1f}% from {record['total']}")
            if total:
                notes.append(f"layer {label} DMA_WAIT {100 * dma_wait / total:.1f}% of TOTAL")

    # Find writes outside the allowed regions
    may_write = [(int(lo, 16), int(hi, 16)) for lo, hi in expect["may_write"]]
    stray = [a for a in observed if a not in expected and a not in status_addrs
             and not in_ranges(a, may_write)]
    if stray:
        failures.append(f"{len(stray)} writes outside the allowed regions, first at "
                        f"{min(stray):x}")
    errors = sum(1 for v in observed.values() for _, _, bresp in v if bresp)
    if errors:
        notes.append(f"{errors} write beats got an error response")

    # Check the read bursts
    read_path = os.path.join(out_dir, "reads.log")
    if os.path.exists(read_path):
        allowed = [(int(lo, 16), int(hi, 16)) for lo, hi in expect["may_read"]] + may_write
        allowed += [(a, a + 8) for a in expected] + [(a, a + 8) for a in status_addrs]
        bad = 0
        for cycle, addr, length in read_reads(read_path):
            beats = length + 1
            end = addr + 8 * beats
            if beats > 16 or (addr >> 12) != ((end - 1) >> 12) or addr & 7:
                failures.append(f"read burst {addr:x} len {length} at cycle {cycle} is illegal")
            elif not all(in_ranges(a, allowed) for a in range(addr, end, 8)):
                bad += 1
                if bad == 1:
                    failures.append(f"read of {addr:x} len {length} at cycle {cycle} is "
                                    f"outside the case's regions")
    else:
        failures.append("reads.log missing")

    for note in notes:
        print(f"  {note}")
    if failures:
        for failure in failures:
            print(f"  FAIL: {failure}")
        print(f"FAIL {name}: {failures[0]}")
        return 1
    print(f"PASS {name}: {len(expected)} words, {len(expect['layers'])} status records")
    return 0


def main():
    if len(sys.argv) != 3:
        print("usage: check_case.py <case_dir> <out_dir>")
        return 2
    return check(sys.argv[1], sys.argv[2])


if __name__ == "__main__":
    sys.exit(main())
