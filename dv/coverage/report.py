#!/usr/bin/env python3
# Coverage report

import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
COVER_SCOPE = "u_cover."


def last_line(path):
    with open(path, errors="replace") as handle:
        lines = [line.strip() for line in handle if line.strip()]
    return lines[-1] if lines else ""


def run_passed(path, sim_log_only=False):
    """Judge the run that wrote a coverage file from the logs beside it."""
    folder = os.path.dirname(path)
    sim_log = os.path.join(folder, "sim.log")
    check_log = os.path.join(folder, "check.log")
    unit_log = os.path.join(folder, "run.log")
    if os.path.isfile(sim_log):
        with open(sim_log, errors="replace") as handle:
            text = handle.read()
        passed = "TEST PASSED" in text
        if sim_log_only:
            return passed and "%Error" not in text
        return passed and os.path.isfile(check_log) and last_line(check_log).startswith("PASS")
    if os.path.isfile(unit_log):
        with open(unit_log, errors="replace") as handle:
            return "TEST PASSED" in handle.read()
    return False


def read_exclusions(path):
    """Return {file: [(first, last, reason)]} from lines of 'file lines reason'.

    The lines are a range such as 120-124, or the exact text of the excluded line in
    double quotes, which still finds the line after edits elsewhere in the file.
    """
    ranges = defaultdict(list)
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r'(\S+)\s+(?:(\d+)(?:-(\d+))?|"([^"]+)")\s+(.+)', text)
            if not match:
                sys.exit(f"{path}:{number}: expected 'file first-last reason' or 'file \"text\" reason'")
            name, first, last, quoted, reason = match.groups()
            if quoted is None:
                ranges[name].append((int(first), int(last or first), reason))
                continue
            with open(os.path.join(ROOT, name), errors="replace") as source:
                found = [at for at, code in enumerate(source, 1) if code.strip() == quoted]
            if not found:
                sys.exit(f"{path}:{number}: '{quoted}' is no longer in {name}")
            ranges[name].extend((at, at, reason) for at in found)
    return ranges


def read_info(path):
    """Return {file: {"line": [(line, hits)], "branch": [(line, hits)]}} from lcov records."""
    files = {}
    current = None
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if line.startswith("SF:"):
                name = os.path.relpath(os.path.join(ROOT, line[3:]), ROOT)
                current = files.setdefault(name, {"line": [], "branch": []})
            elif line.startswith("DA:"):
                at, hits = line[3:].split(",")[:2]
                current["line"].append((int(at), int(hits)))
            elif line.startswith("BRDA:"):
                at, _, _, hits = line[5:].split(",")
                current["branch"].append((int(at), 0 if hits == "-" else int(hits)))
            elif line == "end_of_record" or line.startswith(("TN:", "FN", "LF:", "LH:", "BRF:",
                                                              "BRH:")):
                continue
            elif line:
                sys.exit(f"coverage: {path}:{number}: unexpected line '{line}'")
    return files


def read_covers(path):
    """Return {label: hits} for the cover points of one run, with generate indices."""
    covers = defaultdict(int)
    with open(path, errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            body, count = line.rstrip("\n").rsplit("' ", 1)
            keys = dict(field.split("\x02", 1) for field in body[3:].split("\x01") if "\x02" in field)
            hier = keys.get("h", "")
            if keys.get("page", "").startswith("v_user") and COVER_SCOPE in hier:
                covers[hier.split(COVER_SCOPE, 1)[1]] += int(count)
    return covers


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description="Report RTL coverage from verilator_coverage")
    parser.add_argument("files", nargs="+", help="coverage.dat files")
    parser.add_argument("--exclusions", required=True, help="excluded RTL line ranges")
    parser.add_argument("--cover-reasons", required=True,
                        help="reasons for cover points that the tests do not hit")
    parser.add_argument("--min", type=float, required=True, help="lowest passing total in percent")
    parser.add_argument("--out", required=True, help="folder for the merged file and tables")
    parser.add_argument("--rtl", default="rtl/", help="count only files under this folder")
    parser.add_argument("--sim-log-only", action="store_true",
                        help="judge case runs on sim.log alone, for runners that write no check.log")
    args = parser.parse_args()

    # Keep the hits of passing runs only
    passing = []
    for path in args.files:
        if not os.path.isfile(path):
            print(f"coverage: no coverage file {path}")
        elif not run_passed(path, args.sim_log_only):
            print(f"coverage: {path} left out, its run failed")
        else:
            passing.append(path)
    print(f"coverage: {len(passing)} passing runs of {len(args.files)}", flush=True)
    if not passing:
        print("coverage: FAILED, no coverage data")
        return 1

    # Merge, annotate and summarize with verilator_coverage
    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")
    info = os.path.join(args.out, "merged.info")
    subprocess.run(["verilator_coverage", "--write", merged] + passing, check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--write-info", info, merged], check=True, cwd=ROOT,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"),
                    "--annotate-min", "1", merged], check=True, cwd=ROOT, stdout=subprocess.DEVNULL)
    print(f"coverage: merged into {merged}, summary {info}", flush=True)

    # Add up line and branch points of the RTL with the exclusions applied
    ranges = read_exclusions(args.exclusions)
    totals = {"line": [0, 0], "branch": [0, 0]}
    rows = []
    for name, points in sorted(read_info(info).items()):
        if not name.startswith(args.rtl):
            continue
        spans = ranges.get(name, [])
        entry = {"line": [0, 0], "branch": [0, 0], "excluded": 0}
        for kind, table in points.items():
            for at, hits in table:
                if any(first <= at <= last for first, last, _ in spans):
                    entry["excluded"] += 1
                    continue
                entry[kind][1] += 1
                entry[kind][0] += hits > 0
        for kind in totals:
            totals[kind][0] += entry[kind][0]
            totals[kind][1] += entry[kind][1]
        rows.append((percent(entry["line"][0] + entry["branch"][0],
                             entry["line"][1] + entry["branch"][1]), name, entry))
    if not rows:
        print("coverage: FAILED, the summary lists no RTL file")
        return 1

    # Print the table, least covered first
    lines = [f"{'file':28} {'line':>16} {'branch':>16} {'excluded':>9}"]
    for _, name, entry in sorted(rows):
        cells = [f"{entry[k][0]:5}/{entry[k][1]:<5} {percent(*entry[k]):4.0f}%" for k in totals]
        lines.append(f"{name:28} {cells[0]} {cells[1]} {entry['excluded']:9}")
    line_pct = percent(*totals["line"])
    branch_pct = percent(*totals["branch"])
    lines.append(f"{'total':28} {totals['line'][0]:5}/{totals['line'][1]:<5} {line_pct:4.1f}% "
                 f"{totals['branch'][0]:5}/{totals['branch'][1]:<5} {branch_pct:4.1f}%")

    # List the cover points, each hit or missed with its reason
    covers = defaultdict(int)
    for path in passing:
        for label, count in read_covers(path).items():
            covers[label] += count
    reasons = {}
    with open(args.cover_reasons) as handle:
        for text in handle:
            if text.strip() and not text.startswith("#"):
                label, reason = text.strip().split(None, 1)
                reasons[label] = reason
    unexplained = 0
    lines.append("")
    for label in sorted(covers):
        verdict = "hit" if covers[label] else "missed"
        if not covers[label]:
            verdict += ": " + reasons.get(label, "NO REASON GIVEN")
            unexplained += label not in reasons
        lines.append(f"{label:52} {covers[label]:10}  {verdict}")
    hit_covers = sum(1 for count in covers.values() if count)
    lines.append(f"cover points hit: {hit_covers} of {len(covers)}, "
                 f"{unexplained} missed without a reason")

    text = "\n".join(lines)
    print(text)
    with open(os.path.join(args.out, "coverage.txt"), "w") as handle:
        handle.write(text + "\n")

    # Judge line and branch coverage separately, and require the cover points
    print(f"coverage: line {line_pct:.1f}%, branch {branch_pct:.1f}%, limit {args.min:.0f}%")
    failed = line_pct < args.min or branch_pct < args.min
    if not covers:
        print("coverage: no cover points in the data, the top-level runs are missing")
        failed = True
    if unexplained:
        print(f"coverage: {unexplained} cover points missed without a reason")
        failed = True
    print("coverage: FAILED" if failed else "coverage: PASSED")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
