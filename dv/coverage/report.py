#!/usr/bin/env python3
# Coverage report

import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
COVER_MODULE = "u_cover."


def read_points(path):
    """Yield (keys, count) for every point of a Verilator coverage file."""
    with open(path, errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            body, count = line.rstrip("\n").rsplit("' ", 1)
            keys = {}
            for field in body[3:].split("\x01"):
                if "\x02" in field:
                    name, value = field.split("\x02", 1)
                    keys[name] = value
            yield keys, int(count)


def read_exclusions(path):
    """Return {file: [(first, last, reason)]} from lines of 'file first-last reason'."""
    ranges = defaultdict(list)
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            words = text.split(None, 2)
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", words[1]) if len(words) > 1 else None
            if len(words) < 3 or not match:
                sys.exit(f"{path}:{number}: expected 'file first-last reason'")
            first = int(match.group(1))
            last = int(match.group(2) or first)
            ranges[words[0]].append((first, last, words[2]))
    return ranges


def excluded(ranges, name, line):
    return any(first <= line <= last for first, last, _ in ranges.get(name, []))


def last_line(path):
    with open(path, errors="replace") as handle:
        lines = [line.strip() for line in handle if line.strip()]
    return lines[-1] if lines else ""


def run_passed(path):
    """Judge the run that wrote a coverage file from the logs beside it."""
    folder = os.path.dirname(path)
    sim_log = os.path.join(folder, "sim.log")
    check_log = os.path.join(folder, "check.log")
    unit_log = os.path.join(folder, "run.log")
    if os.path.isfile(sim_log):
        with open(sim_log, errors="replace") as handle:
            passed = "TEST PASSED" in handle.read()
        return passed and os.path.isfile(check_log) and last_line(check_log).startswith("PASS")
    if os.path.isfile(unit_log):
        with open(unit_log, errors="replace") as handle:
            return "TEST PASSED" in handle.read()
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="Merge coverage files and report RTL coverage")
    parser.add_argument("files", nargs="+", help="coverage.dat files")
    parser.add_argument("--exclusions", required=True, help="excluded RTL line ranges")
    parser.add_argument("--min", type=float, required=True, help="lowest passing total in percent")
    parser.add_argument("--out", required=True, help="folder for the merged file and tables")
    args = parser.parse_args()

    # Count hits of passing runs only. A failing run still lists its points, so code that only
    # it reached is counted as missed rather than dropped.
    files = []
    failed = []
    for path in args.files:
        if not os.path.isfile(path):
            print(f"coverage: no coverage file {path}")
        elif not run_passed(path):
            print(f"coverage: hits of {path} left out, its run failed")
            failed.append(path)
        else:
            files.append(path)
    print(f"coverage: {len(files)} passing runs of {len(args.files)}", flush=True)
    if not files:
        print("coverage: FAILED, no coverage data")
        return 1
    os.makedirs(args.out, exist_ok=True)

    # Merge and annotate with Verilator's own tool for reference
    merged = os.path.join(args.out, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + files, check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"),
                    "--annotate-min", "1", merged], check=False, stdout=subprocess.DEVNULL,
                   stderr=subprocess.DEVNULL, cwd=ROOT)
    print(f"coverage: merged into {merged}", flush=True)

    # Sum every point over runs; a point is one code location whatever the instance
    ranges = read_exclusions(args.exclusions)
    points = defaultdict(int)
    covers = defaultdict(int)
    for path in files + failed:
        passed = path in files
        for keys, count in read_points(path):
            count = count if passed else 0
            name = os.path.normpath(keys.get("f", ""))
            page = keys.get("page", "")
            if page.startswith("v_user"):
                hier = keys.get("h", "")
                if COVER_MODULE in hier:
                    covers[hier.split(COVER_MODULE, 1)[1]] += count
                continue
            if not name.startswith("rtl/"):
                continue
            kind = "branch" if page.startswith("v_branch") else "line"
            if not page.startswith(("v_line", "v_branch")):
                continue
            line = int(keys.get("l", "0"))
            key = (name, kind, line, keys.get("n", ""), keys.get("o", ""))
            points[key] += count

    # Tally per file with the exclusions applied
    table = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0})
    for (name, kind, line, _, _), count in points.items():
        entry = table[name]
        if excluded(ranges, name, line):
            entry["excluded"] += 1
            continue
        entry[kind][1] += 1
        if count > 0:
            entry[kind][0] += 1
    for name in ranges:
        if name not in table:
            print(f"coverage: exclusion names {name}, which has no coverage points")

    # Print the table, least covered first
    rows = []
    totals = {"line": [0, 0], "branch": [0, 0]}
    for name, entry in table.items():
        hit = entry["line"][0] + entry["branch"][0]
        total = entry["line"][1] + entry["branch"][1]
        rows.append((percent(hit, total), name, entry))
        for kind in totals:
            totals[kind][0] += entry[kind][0]
            totals[kind][1] += entry[kind][1]
    rows.sort()

    lines = [f"{'file':28} {'line':>15} {'branch':>15} {'both':>7} {'excluded':>9}"]
    for both, name, entry in rows:
        line_hit, line_total = entry["line"]
        branch_hit, branch_total = entry["branch"]
        lines.append(f"{name:28} {line_hit:5}/{line_total:<5} {percent(line_hit, line_total):3.0f}% "
                     f"{branch_hit:5}/{branch_total:<5} {percent(branch_hit, branch_total):3.0f}% "
                     f"{both:6.1f}% {entry['excluded']:9}")
    line_pct = percent(*totals["line"])
    branch_pct = percent(*totals["branch"])
    both_pct = percent(totals["line"][0] + totals["branch"][0],
                       totals["line"][1] + totals["branch"][1])
    lines.append(f"{'total':28} {totals['line'][0]:5}/{totals['line'][1]:<5} {line_pct:3.1f}% "
                 f"{totals['branch'][0]:5}/{totals['branch'][1]:<5} {branch_pct:3.1f}% "
                 f"{both_pct:6.1f}%")

    # List the cover points
    lines.append("")
    lines.append(f"{'cover point':44} {'hits':>10}")
    for label in sorted(covers):
        lines.append(f"{label:44} {covers[label]:10}  {'hit' if covers[label] else 'NOT HIT'}")
    hit_covers = sum(1 for count in covers.values() if count)
    lines.append(f"cover points hit: {hit_covers} of {len(covers)}")

    text = "\n".join(lines)
    print(text)
    with open(os.path.join(args.out, "coverage.txt"), "w") as handle:
        handle.write(text + "\n")

    # Judge line and branch coverage separately against the limit
    print(f"coverage: line {line_pct:.1f}%, branch {branch_pct:.1f}%, limit {args.min:.0f}%")
    if line_pct < args.min or branch_pct < args.min:
        print("coverage: FAILED")
        return 1
    print("coverage: PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
