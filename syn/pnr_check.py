#!/usr/bin/env python3
# Layout sign-off check on the ORFS reports

import json
import re
import sys


def fail(message):
    print(f"pnr check: FAIL: {message}")
    sys.exit(1)


def read(path):
    try:
        with open(path, errors="replace") as handle:
            return handle.read()
    except OSError:
        fail(f"missing {path}")


def section(report, title):
    """Return the body of one '==== title ----' section of a finish report."""
    match = re.search(r"^=+\n" + re.escape(title) + r"\n-+\n(.*?)(?=^=+\n|\Z)",
                      report, re.M | re.S)
    if match is None:
        fail(f"section '{title}' missing from the finish report")
    return match.group(1)


def number(text, pattern, what):
    match = re.search(pattern, text)
    if match is None:
        fail(f"no {what} in its section")
    return float(match.group(1))


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: pnr_check.py REPORTS_DIR LOGS_DIR")
    reports, logs = sys.argv[1], sys.argv[2]
    failures = []

    # Check that both corners were loaded for the final timing
    final_log = read(f"{logs}/6_report.log")
    for corner in ("slow", "fast"):
        if not re.search(rf"-corner {corner}\b", final_log):
            fail(f"corner {corner} not loaded in 6_report.log")
    print("pnr check: slow and fast corners loaded")

    # Check routing completion and router DRC
    route_log = read(f"{logs}/5_2_route.log")
    if "Complete detail routing" not in route_log:
        fail("detailed routing did not complete")
    if "unrouted nets" in route_log:
        failures.append("unrouted nets")
    drc = read(f"{reports}/5_route_drc.rpt")
    violations = len(re.findall(r"violation type", drc))
    print(f"pnr check: router DRC violations {violations}")
    if violations:
        failures.append(f"{violations} router DRC violations")

    # Check setup and hold over every corner
    finish = read(f"{reports}/6_finish.rpt")
    setup = number(section(finish, "finish report_worst_slack"),
                   r"worst slack max (-?[\d.]+)", "worst setup slack")
    hold_slacks = re.findall(r"(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)",
                             section(finish, "finish report_checks -path_delay min"))
    if not hold_slacks:
        fail("no hold slack in its section")
    hold = min(float(slack) for slack in hold_slacks)
    setup_count = number(section(finish, "finish setup_violation_count"),
                         r"setup violation count (\d+)", "setup violation count")
    hold_count = number(section(finish, "finish hold_violation_count"),
                        r"hold violation count (\d+)", "hold violation count")
    print(f"pnr check: worst setup slack {setup:.3f} ns, {setup_count:.0f} violations")
    print(f"pnr check: worst hold slack {hold:.3f} ns, {hold_count:.0f} violations")
    if setup < 0 or setup_count:
        failures.append("setup violations")
    if hold < 0 or hold_count:
        failures.append("hold violations")

    # Report the size of the layout
    metrics = json.loads(read(f"{logs}/6_report.json"))
    sizes = {}
    for key in ("instance__count__stdcell", "instance__count__macros", "die__area",
                "instance__utilization"):
        name = f"finish__design__{key}"
        if name not in metrics:
            fail(f"no {name} in 6_report.json")
        sizes[key] = float(metrics[name])
    print(f"pnr check: {sizes['instance__count__stdcell']:.0f} standard cells, "
          f"{sizes['instance__count__macros']:.0f} macros, "
          f"die {sizes['die__area'] / 1e6:.3f} mm2, "
          f"utilization {100 * sizes['instance__utilization']:.1f}%")

    if failures:
        fail(", ".join(failures))
    print("pnr check: PASS")


if __name__ == "__main__":
    main()
