#!/usr/bin/env python3
"""Run the CI checks and print one closing tally."""

import glob
import os
import re
import resource
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.environ.get("BUILD", os.path.join(ROOT, "build"))

TOOLS = ["verilator", "verilator_coverage", "slang", "yosys", "sby", "eqy", "yices-smt2", "ccache",
         "make"]

# Stop starting steps once the run nears the CI limit of two hours
BUDGET = int(os.environ.get("CI_BUDGET", "6600"))
MODULES = ["numpy", "onnx", "onnxruntime"]


def run_step(name, cmd, timeout, env=None):
    """Run one make target or script; return (passed, failed)."""
    print(f"== {name}: {' '.join(cmd)} (time-out {timeout} s)", flush=True)
    log_path = os.path.join(BUILD, "ci", name.replace(" ", "_") + ".log")
    os.makedirs(os.path.dirname(log_path), exist_ok=True)
    start = time.time()
    before = resource.getrusage(resource.RUSAGE_CHILDREN)
    try:
        with open(log_path, "w") as log:
            proc = subprocess.run(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=timeout, env=env)
        status = proc.returncode
    except subprocess.TimeoutExpired:
        status = "timeout"
    seconds = time.time() - start
    after = resource.getrusage(resource.RUSAGE_CHILDREN)
    cpu = (after.ru_utime - before.ru_utime) + (after.ru_stime - before.ru_stime)
    with open(log_path, errors="replace") as log:
        text = log.read()
    tally = re.findall(r"^(?:\w+: )?(\d+) passed, (\d+) failed", text, re.M)
    if tally:
        passed, failed = (int(v) for v in tally[-1])
        # A step that ran nothing or failed without a count is one failure
        if (status != 0 or passed == 0) and failed == 0:
            failed = 1
    else:
        passed, failed = (1, 0) if status == 0 else (0, 1)
    verdict = "PASS" if status == 0 and failed == 0 else f"FAIL ({status})"
    print(f"   {verdict} in {seconds:.0f} s ({cpu:.0f} s of processor time), {passed} passed, "
          f"{failed} failed, log {log_path}", flush=True)
    if verdict != "PASS":
        print("   last lines:")
        for line in text.splitlines()[-15:]:
            print("   | " + line)
    return passed, failed


def main():
    passed = failed = 0

    # Check tools and packages
    for tool in TOOLS:
        if shutil.which(tool) is None:
            print(f"missing tool: {tool}")
            failed += 1
    for module in MODULES:
        probe = subprocess.run([sys.executable, "-c", f"import {module}"])
        if probe.returncode != 0:
            print(f"missing Python module: {module}")
            failed += 1

    # Drop coverage files of earlier runs, so the report reads only this run's
    shutil.rmtree(os.path.join(BUILD, "coverage"), ignore_errors=True)
    shutil.rmtree(os.path.join(BUILD, "rdr-coverage"), ignore_errors=True)
    for path in glob.glob(os.path.join(BUILD, "unit-*", "coverage.dat")):
        os.remove(path)
    for path in glob.glob(os.path.join(BUILD, "rdr-unit-*", "coverage.dat")):
        os.remove(path)

    # Run lint, elaboration, tests, coverage, proofs and mutants in turn. The
    # tests run on the instrumented builds, and the coverage step merges the
    # files that those same runs wrote.
    start = time.time()
    make = ["make", f"BUILD={BUILD}"]
    steps = [
        ("lint", make + ["-j2", "lint"], 900),
        ("elab", make + ["elab"], 900),
        ("unit tests", make + ["test-units"], 1800),
        ("top tests", make + ["test-top-cov"], 2400),
        ("model self-test", [sys.executable, "dv/model/selftest.py"], 900),
        ("formal", make + ["formal"], 1800),
        ("coverage", make + ["coverage-report"], 600),
        ("mutants", make + ["mutants"], 3600),
        ("radar lint", make + ["-j2", "rdr-lint"], 900),
        ("radar elab", make + ["rdr-elab"], 900),
        ("radar unit tests", make + ["rdr-test-units"], 1200),
        ("radar top tests", make + ["rdr-test-top-cov"], 1800),
        ("radar model self-test", make + ["rdr-selftest"], 600),
        ("radar formal", make + ["rdr-formal"], 1800),
        ("radar coverage", make + ["rdr-coverage-report"], 600),
        ("radar mutants", make + ["rdr-mutants"], 2400),
    ]
    units_passed = False
    for name, cmd, timeout in steps:
        left = int(BUDGET - (time.time() - start))
        if left < 60:
            print(f"== {name}: FAIL, not started because the run has used its {BUDGET} s")
            failed += 1
            continue
        env = dict(os.environ)
        if name == "mutants" and units_passed:
            # The unit tests just passed on this tree, so skip the mutant baseline runs
            env["MUTANT_BASELINE"] = "0"
        step_passed, step_failed = run_step(name, cmd, min(timeout, left), env)
        if name == "unit tests":
            units_passed = step_failed == 0
        passed += step_passed
        failed += step_failed
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"ci: {time.time() - start:.0f} s in all, "
          f"{usage.ru_utime + usage.ru_stime:.0f} s of processor time")

    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
