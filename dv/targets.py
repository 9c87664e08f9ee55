#!/usr/bin/env python3
# Customer target measurement

import argparse
import json
import os
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor, as_completed

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.dont_write_bytecode = True
sys.path[:0] = [os.path.join(ROOT, "dv"), os.path.join(ROOT, "dv", "model")]

import check_case  # noqa: E402
import run_tests  # noqa: E402

GENERATOR = os.path.join(ROOT, "dv", "model", "gen_cases.py")
CHECKER = os.path.join(ROOT, "dv", "model", "check_case.py")
FILE_LISTS = ["rtl/sim.f", "dv/checkers/checkers.f", "dv/tb/tb.f"]
PE_FILES = ["rtl/wf_pe.v", "rtl/wf_hist.v", "rtl/wf_addtree.v"]

# A register is a signal that is the target of a nonblocking assignment at
# the start of a statement. Combinational always blocks in these files use
# blocking assignments only, so their regs (hist_part, group_word) drop out.
NONBLOCKING = re.compile(r"^\s*(?:if\s*\(.*\)\s*)?(\w+)\s*(?:\[[^\]]*\])?\s*<=")
DECLARATION = re.compile(r"^\s*(?:output\s+)?reg\b[^;]*?(\w+)\s*(?:\[[^\]]*\]\s*)*;")


def read_list(path):
    """Return the source files named in a Verilator file list."""
    files = []
    with open(os.path.join(ROOT, path)) as handle:
        for line in handle:
            word = line.split("//", 1)[0].strip()
            if word and not word.startswith(("-", "+")):
                files.append(word)
    return files


def find_registers(path):
    """Return {name: declaration line} for the registers of one RTL file."""
    with open(os.path.join(ROOT, path)) as handle:
        lines = handle.read().splitlines()
    targets = set()
    for line in lines:
        match = NONBLOCKING.match(line.split("//", 1)[0])
        if match:
            targets.add(match.group(1))
    registers = {}
    for number, line in enumerate(lines, 1):
        match = DECLARATION.match(line.split("//", 1)[0])
        if match and match.group(1) in targets:
            registers[match.group(1)] = number
    missing = targets - set(registers)
    if missing:
        sys.exit(f"{path}: no declaration found for {', '.join(sorted(missing))}")
    return registers, len(lines)


def write_vlt(path):
    """Write a control file that leaves toggle coverage on PE registers only."""
    text = ["`verilator_config", ""]
    text.append("// Keep every other source out of coverage")
    sources = {name for listing in FILE_LISTS for name in read_list(listing)}
    for name in sorted(sources - set(PE_FILES)):
        text.append(f'coverage_off -file "*{name}"')
    text.append('coverage_off -file "*.vh"')

    # Verilator has no per-signal switch here, so every line but a register
    # declaration is switched off.
    text += ["", "// Keep only register declarations in PE files"]
    for name in PE_FILES:
        registers, length = find_registers(name)
        start = 1
        for line in sorted(registers.values()) + [length + 1]:
            if line > start:
                text.append(f'coverage_off -file "*{name}" -lines {start}-{line - 1}')
            start = line + 1
    os.makedirs(os.path.dirname(os.path.abspath(path)), exist_ok=True)
    with open(path, "w") as handle:
        handle.write("\n".join(text) + "\n")
    for name in PE_FILES:
        print(f"{name}: registers {' '.join(sorted(find_registers(name)[0]))}")
    print(f"wrote {path}")


def read_toggles(path, registers):
    """Return {(module, register): toggle count} from a coverage file."""
    # Verilator writes one point per bit and direction for a module, already
    # summed over its instances (the hierarchy reads g_row[*].u_pe).
    counts = {}
    with open(path, errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, _, number = line.rstrip().rpartition("' ")
            fields = dict(item.split("\x02", 1) for item in key[3:].split("\x01") if item)
            page = fields.get("page", "")
            if not page.startswith("v_toggle/"):
                continue
            module = page.split("/", 1)[1]
            name = re.sub(r"\[.*$", "", fields.get("o", "").split(":", 1)[0])
            if name not in registers.get(module, ()):
                continue
            counts[(module, name)] = counts.get((module, name), 0) + int(number)
    return counts


def case_condition(case_dir):
    """Return (latency, ready percent) from the axi line of a case script."""
    with open(os.path.join(case_dir, "case.txt")) as handle:
        for line in handle:
            words = line.split()
            if len(words) >= 3 and words[0] == "axi":
                return int(words[1]), int(words[2])
    return None, None


def read_stalls(out_dir):
    """Return {descriptor: [(DMA_WAIT, before, after), ...]} from stall.log in record order."""
    stalls = {}
    path = os.path.join(out_dir, "stall.log")
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if len(fields) == 5:
                    stalls.setdefault(int(fields[1], 16), []).append(
                        tuple(int(f) for f in fields[2:]))
    return stalls


def status_records(case_dir, out_dir):
    """Pair every expected layer record with the status words the design wrote."""
    with open(os.path.join(case_dir, "expect.json")) as handle:
        expect = json.load(handle)
    observed = {}
    write_path = os.path.join(out_dir, "writes.log")
    if os.path.exists(write_path):
        for _, addr, data, _ in check_case.read_writes(write_path):
            observed.setdefault(addr & ~7, []).append(data)
    stalls = read_stalls(out_dir)
    seen = {}
    layers = []
    for record in expect["layers"]:
        desc = int(record["desc"], 16)
        index = seen.get(desc, 0)
        seen[desc] = index + 1
        words = [observed.get(desc + 32 + 8 * k, []) for k in range(3)]
        layer = {"label": f"{record['job']}.{record['layer']}", "shape": record["shape"],
                 "model": record["total"], "model_dma_wait": record["dma_wait"],
                 "total": None, "dma_wait": None, "stepping": None, "steps": None,
                 "wait_before": None, "wait_after": None,
                 "estimate": record.get("speedup_estimate"),
                 "utilization": record.get("lane_utilization"),
                 "tolerance": expect.get("total_tolerance")}
        if all(len(w) > index for w in words):
            layer["total"] = words[0][index] >> 32
            layer["stepping"] = words[1][index] & 0xFFFFFFFF
            layer["dma_wait"] = words[1][index] >> 32
            layer["steps"] = words[2][index] >> 32

        # Take the split of the same record from the testbench, whose total must agree
        split = stalls.get(desc, [])
        if len(split) > index and layer["dma_wait"] == split[index][0]:
            layer["wait_before"], layer["wait_after"] = split[index][1:]
        base = (16 if "a16" in layer["shape"] else 8) * (16 if "w16" in layer["shape"] else 8)
        layer["base"] = base
        layers.append(layer)
    return layers


def checker_failures(out_dir):
    """Return the checker's failure lines other than TOTAL tolerance misses."""
    path = os.path.join(out_dir, "check.log")
    if not os.path.exists(path):
        return None
    with open(path, errors="replace") as handle:
        lines = [line.strip() for line in handle]
    failures = [line[len("FAIL: "):] for line in lines if line.startswith("FAIL: ")]
    return [f for f in failures if not re.match(r"layer \S+: TOTAL \d+ is ", f)]


def percent(value):
    return "-" if value is None else f"{100 * value:.1f}%"


def run_all(args, entries):
    """Run every entry with its own coverage file and collect the results."""
    results = []
    print(f"running {len(entries)} cases, {args.jobs} at a time", flush=True)
    with ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
        futures = {}
        for name, plusargs, timeout in entries:
            label = name + "".join("_" + w.lstrip("+").replace("=", "") for w in plusargs
                                   if w.startswith(("+seed=", "+axi_seed=")))
            out_dir = os.path.join(args.out, "run", label)
            coverage = os.path.join(out_dir, "coverage.dat")
            extra = plusargs + [f"+verilator+coverage+file+{coverage}"]
            future = pool.submit(run_tests.run_case, args, name, extra, timeout)
            futures[future] = (name, label, out_dir, coverage)
        for number, future in enumerate(as_completed(futures), 1):
            name, label, out_dir, coverage = futures[future]
            passed, reason, seconds = future.result()
            case_dir = run_tests.find_case(name, args.cases)
            result = {"name": name, "label": label, "passed": passed, "reason": reason,
                      "out_dir": out_dir, "coverage": coverage, "case_dir": case_dir,
                      "layers": [], "condition": (None, None)}
            if case_dir:
                result["condition"] = case_condition(case_dir)
                result["layers"] = status_records(case_dir, out_dir)
            failures = checker_failures(out_dir)
            if passed:
                result["exact"] = True
            elif failures is None:
                result["exact"] = False
            else:
                result["exact"] = not failures and "TEST FAILED" not in reason
                if failures:
                    result["reason"] = failures[0]
            verdict = "PASS" if passed else ("exact, TOTAL off" if result["exact"] else "FAIL")
            print(f"[{number}/{len(entries)}] {verdict} {label} ({seconds:.1f} s): {reason}",
                  flush=True)
            results.append(result)
    return sorted(results, key=lambda r: r["label"])


def report(args, results, registers):
    lines = []

    # Tabulate layers
    width = max([len(r["label"]) for r in results] + [4])
    header = (f"{'case':{width}} {'layer':5} {'shape':34} {'TOTAL':>7} {'model':>7} "
              f"{'error':>7} {'DMA_WAIT':>8} {'before':>6} {'after':>6} {'model':>6}  output")
    lines += [header, "-" * len(header)]
    cycle_errors = []
    stall_shares = []
    for result in results:
        latency, ready = result["condition"]
        at_condition = (latency, ready) == (args.latency, args.ready)
        output = "exact" if result["exact"] else "FAIL"
        if not at_condition:
            output += f" (axi {latency} {ready})"
        if not result["layers"]:
            lines.append(f"{result['label']:{width}} {'-':5} {'no layer records':34} "
                         f"{'':7} {'':7} {'':7} {'':8} {'':6} {'':6} {'':6}  {output}")
        for layer in result["layers"]:
            error = share = model_share = before = after = None
            if layer["total"] is not None and layer["model"]:
                error = (layer["total"] - layer["model"]) / layer["model"]
            if layer["model"] and layer["tolerance"] is not None and at_condition:
                missing = float("inf") if error is None else abs(error)
                cycle_errors.append((missing, result["label"], layer["label"]))
            if layer["total"] and layer["shape"].startswith("conv"):
                share = layer["dma_wait"] / layer["total"]
                if layer["wait_before"] is not None:
                    before = layer["wait_before"] / layer["total"]
                    after = layer["wait_after"] / layer["total"]
                if layer["model"]:
                    model_share = layer["model_dma_wait"] / layer["model"]
                if at_condition:
                    stall_shares.append((share, result["label"], layer["label"],
                                         layer["dma_wait"], layer["total"],
                                         layer["wait_before"], layer["wait_after"]))
            total = "none" if layer["total"] is None else str(layer["total"])
            error_text = "-" if error is None else f"{100 * error:+.1f}%"
            if error is not None and layer["tolerance"] is None:
                error_text += "*"
            lines.append(f"{result['label']:{width}} {layer['label']:5} {layer['shape']:34} "
                         f"{total:>7} {layer['model']:>7} {error_text:>7} "
                         f"{percent(share):>8} {percent(before):>6} {percent(after):>6} "
                         f"{percent(model_share):>6}  {output}")
    lines.append("* reported only, the case has no TOTAL tolerance")
    lines.append("before, after: DMA_WAIT before and after the layer's first step, "
                 "from stall.log, as shares of TOTAL")

    # Sum PE register toggles
    toggles = {}
    for result in results:
        if result["label"] not in (args.sparse, args.dense) or not result["exact"]:
            continue
        if os.path.exists(result["coverage"]):
            counts = read_toggles(result["coverage"], registers)
            toggles[result["label"]] = (sum(counts.values()), counts)
    lines.append("")
    ratio = None
    if args.sparse in toggles and args.dense in toggles:
        dense, dense_counts = toggles[args.dense]
        sparse, sparse_counts = toggles[args.sparse]
        lines.append(f"{'PE register toggles':28} {'dense':>14} {'50% zero':>14} {'ratio':>7}")
        for key in sorted(dense_counts):
            share = sparse_counts.get(key, 0) / dense_counts[key] if dense_counts[key] else 0
            lines.append(f"{key[0] + '.' + key[1]:28} {dense_counts[key]:>14} "
                         f"{sparse_counts.get(key, 0):>14} {100 * share:>6.1f}%")
        if dense:
            ratio = sparse / dense
        lines.append(f"{'all registers':28} {dense:>14} {sparse:>14} {percent(ratio):>7}")
    else:
        lines.append(f"PE register toggles: no coverage data from exact runs of {args.dense} "
                     f"and {args.sparse}")

    # Compare speedup estimates with the measured speedup
    lines += ["", f"{'speedup':{width}} {'layer':5} {'shape':34} {'estimate':>8} "
              f"{'measured':>8} {'lanes':>6}"]
    for result in results:
        if not result["label"].startswith(tuple(args.speedup_cases)):
            continue
        for layer in result["layers"]:
            if layer["estimate"] is None:
                continue
            measured = "-"
            if layer["stepping"]:
                measured = f"{layer['steps'] * layer['base'] / layer['stepping']:.2f}"
            lines.append(f"{result['label']:{width}} {layer['label']:5} {layer['shape']:34} "
                         f"{layer['estimate']:>8.2f} {measured:>8} "
                         f"{percent(layer['utilization']):>6}")
    lines.append("measured: STEPS x P_act x P_wgt over STEPPING from the status record, "
                 "lanes: model lane utilization")

    # Judge targets
    lines.append("")
    exact = [r for r in results if r["exact"]]
    wrong = [r["label"] for r in results if not r["exact"]]
    first = "" if not wrong else f", not exact: {', '.join(wrong)}"
    if results:
        lines.append(f"target 1 bit-exact output: {'met' if not wrong else 'missed'} "
                     f"({len(exact)} of {len(results)} cases{first})")
    else:
        lines.append("target 1 bit-exact output: not measured")
    if cycle_errors:
        worst = max(cycle_errors)
        over = sum(1 for e in cycle_errors if e[0] > args.cycle_limit)
        verdict = "met" if not over else "missed"
        lines.append(f"target 2 TOTAL within {100 * args.cycle_limit:.0f}% of model: {verdict} "
                     f"(worst {100 * worst[0]:.1f}% on {worst[1]} layer {worst[2]}, "
                     f"{over} of {len(cycle_errors)} layers over)")
    else:
        lines.append("target 2 TOTAL within model: not measured")
    if stall_shares:
        worst = max(stall_shares)
        over = sum(1 for s in stall_shares if s[0] > args.stall_limit)
        verdict = "met" if not over else "missed"
        cycles = sum(s[4] for s in stall_shares)
        overall = sum(s[3] for s in stall_shares) / cycles
        lines.append(f"target 3 DMA_WAIT at most {100 * args.stall_limit:.0f}% of TOTAL on conv "
                     f"layers: {verdict} (worst {100 * worst[0]:.1f}% on {worst[1]} layer "
                     f"{worst[2]}, {over} of {len(stall_shares)} layers over, "
                     f"{100 * overall:.1f}% of all conv cycles)")

        # Split the waits at each layer's first step
        split = [s for s in stall_shares if s[5] is not None]
        if split:
            missing = len(stall_shares) - len(split)
            split_cycles = sum(s[4] for s in split)
            before = sum(s[5] for s in split) / split_cycles
            after = sum(s[6] for s in split) / split_cycles
            over_split = [s for s in split if s[0] > args.stall_limit]
            over_before = sum(1 for s in over_split if s[5] > args.stall_limit * s[4])
            over_after = sum(1 for s in over_split if s[6] > args.stall_limit * s[4])
            lines.append(f"  split at the first step: {100 * before:.1f}% of conv cycles before "
                         f"it and {100 * after:.1f}% after it; of the {len(over_split)} layers "
                         f"over, {over_before} wait more than "
                         f"{100 * args.stall_limit:.0f}% before it and {over_after} after it"
                         + (f"; {missing} layers without a split" if missing else ""))
        else:
            lines.append("  split at the first step: no stall.log records")
    else:
        lines.append("target 3 DMA_WAIT share: not measured")
    if ratio is not None:
        verdict = "met" if ratio <= args.toggle_limit else "missed"
        lines.append(f"target 4 PE toggles at 50% zeros at most {100 * args.toggle_limit:.0f}% "
                     f"of dense: {verdict} ({100 * ratio:.1f}%)")
    else:
        lines.append("target 4 PE toggle ratio: not measured")
    return lines


def power_figures(results):
    """Tabulate gated PE-cycles and sleeping macro-cycles between layer completions.

    The testbench monitor writes one power.log line with running totals when a layer's status
    record is addressed, so each row covers the cycles since the previous layer completed.
    """
    lines = ["", "Power control per layer (PE-cycles gated of 64 per cycle, macro-cycles "
             "asleep of 16 activation and 4 weight macros per cycle)"]
    header = (f"{'case':30} {'layer':6} {'cycles':>8} {'gated PE':>10} {'share':>6} "
              f"{'act sleep':>10} {'wgt sleep':>10}")
    lines += [header, "-" * len(header)]
    for result in results:
        path = os.path.join(result["out_dir"], "power.log")
        if not os.path.exists(path):
            continue
        labels = {}
        if result["case_dir"]:
            with open(os.path.join(result["case_dir"], "expect.json")) as handle:
                for record in json.load(handle)["layers"]:
                    labels.setdefault(int(record["desc"], 16), []).append(
                        f"{record['job']}.{record['layer']}")
        previous = [0, 0, 0, 0]
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if len(fields) != 5:
                    continue
                cycle, gated, act, wgt = (int(fields[0]), int(fields[2]), int(fields[3]),
                                          int(fields[4]))
                desc = int(fields[1], 16)
                label = labels[desc].pop(0) if labels.get(desc) else f"@{desc:x}"
                cycles = cycle - previous[0]
                share = (gated - previous[1]) / max(64 * cycles, 1)
                lines.append(f"{result['label']:30} {label:6} {cycles:8} "
                             f"{gated - previous[1]:10} {100 * share:5.1f}% "
                             f"{act - previous[2]:10} {wgt - previous[3]:10}")
                previous = [cycle, gated, act, wgt]
    return lines


def main():
    parser = argparse.ArgumentParser(description="Measure the customer targets at the top level")
    parser.add_argument("--write-vlt", metavar="FILE",
                        help="write the PE toggle coverage control file and stop")
    parser.add_argument("--sim", help="testbench built with the control file and --coverage-toggle")
    parser.add_argument("--out", help="folder for generated cases, runs and results")
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests", "lists",
                                                       "regression.txt"),
                        help="test list to run")
    parser.add_argument("--jobs", type=int,
                        default=int(os.environ.get("JOBS") or os.cpu_count() or 1),
                        help="cases run at once (default: JOBS from make, else one per CPU)")
    parser.add_argument("--timeout", type=float, default=1800.0, help="seconds per case")
    parser.add_argument("--latency", type=int, default=40)
    parser.add_argument("--ready", type=int, default=80, help="AXI ready percentage")
    parser.add_argument("--dense", default="toggle_dense")
    parser.add_argument("--sparse", default="toggle_zero50")
    parser.add_argument("--release-edges", type=int, default=3,
                        help="clock edges from rst_n rising to the end of internal reset")
    parser.add_argument("--speedup-cases", nargs="*",
                        default=["gesture_net", "gesture_stream", "toggle_dense",
                                 "toggle_zero50"],
                        help="cases whose layers get a speedup line")
    parser.add_argument("--cycle-limit", type=float, default=0.03)
    parser.add_argument("--stall-limit", type=float, default=0.05)
    parser.add_argument("--toggle-limit", type=float, default=0.60)
    args = parser.parse_args()
    if args.write_vlt:
        write_vlt(args.write_vlt)
        return 0
    if not args.sim or not args.out:
        parser.error("--sim and --out are needed unless --write-vlt is given")
    args.sim = os.path.abspath(args.sim)
    args.out = os.path.abspath(args.out)

    # Regenerate every case so that model totals come from the current model
    generated = os.path.join(args.out, "cases")
    print(f"generating cases into {generated}", flush=True)
    command = [sys.executable, GENERATOR, "--out", generated]
    result = subprocess.run(command, stdout=subprocess.DEVNULL)
    if result.returncode != 0:
        print(f"case generator exit status {result.returncode}")
        return 1

    # Run the list and both toggle cases
    entries = run_tests.parse_list(args.list)
    for name in (args.dense, args.sparse):
        if not any(n == name and not p for n, p, _ in entries):
            entries.append((name, [], None))
    args.cases = [generated]
    args.checker = CHECKER
    args.seed = 1
    # The testbench checkers count 2 edges from rst_n rising to the end of the
    # internal reset, one fewer than the design takes, and report a false
    # alarm on the first APB access. Three edges match the design exactly.
    args.plusargs = [f"+reset_release_edges={args.release_edges}"]
    results = run_all(args, entries)

    # Report
    registers = {os.path.splitext(os.path.basename(f))[0]: set(find_registers(f)[0])
                 for f in PE_FILES}
    lines = report(args, results, registers) + power_figures(results)
    print()
    print("\n".join(lines))
    with open(os.path.join(args.out, "results.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"\nresults written to {os.path.join(args.out, 'results.txt')}")
    return 1 if any(line.endswith("not measured") for line in lines) else 0


if __name__ == "__main__":
    sys.exit(main())
