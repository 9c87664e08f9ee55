#!/usr/bin/env python3
# Top-level test runner

import argparse
import os
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
CASES = os.path.join(ROOT, "dv", "tests", "cases")
CHECKER = os.path.join(ROOT, "dv", "model", "check_case.py")
GENERATOR = os.path.join(ROOT, "dv", "model", "gen_cases.py")
RANDOM_GENERATOR = os.path.join(ROOT, "dv", "model", "gen_random.py")


def parse_list(path):
    """Return (name, plusargs, timeout) for every entry of a test list."""
    entries = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            plusargs = [w for w in words[1:] if w.startswith("+")]
            timeout = None
            for word in words[1:]:
                if word.startswith("timeout="):
                    timeout = float(word.split("=", 1)[1])
                elif not word.startswith("+"):
                    sys.exit(f"{path}:{number}: cannot parse '{word}'")
            entries.append((words[0], plusargs, timeout))
    return entries


def find_case(name, search):
    if os.path.isdir(name):
        return os.path.abspath(name)
    for folder in search:
        path = os.path.join(folder, name)
        if os.path.isfile(os.path.join(path, "case.txt")):
            return os.path.abspath(path)
    return None


def last_line(text, marker):
    for line in reversed(text.splitlines()):
        if marker in line:
            return line.strip()
    return ""


def run_case(args, name, plusargs, timeout):
    """Run the testbench and the checker on one case; return (passed, reason, seconds)."""
    start = time.time()
    case_dir = find_case(name, args.cases)
    if case_dir is None and name.startswith("random_") and getattr(args, "generate", True):
        generated = os.path.abspath(os.path.join(args.out, "gen"))
        subprocess.run([sys.executable, RANDOM_GENERATOR, "--out", generated, name],
                       stdout=subprocess.DEVNULL)
        case_dir = find_case(name, [generated])
    if case_dir is None:
        return False, "case not found", 0.0
    label = os.path.basename(case_dir.rstrip("/"))
    label += "".join("_" + w.lstrip("+").replace("=", "") for w in plusargs
                     if w.startswith(("+seed=", "+axi_seed=")))
    out_dir = os.path.abspath(os.path.join(args.out, "run", label))
    shutil.rmtree(out_dir, ignore_errors=True)
    os.makedirs(out_dir)

    # Run the simulation
    seed = args.seed
    for word in plusargs:
        if word.startswith("+seed="):
            seed = int(word.split("=", 1)[1])
    command = [args.sim, f"+case={case_dir}", f"+out={out_dir}",
               "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    if not any(w.startswith("+seed=") for w in plusargs):
        command.append(f"+seed={seed}")
    command += args.plusargs + plusargs
    sim_log = os.path.join(out_dir, "sim.log")
    try:
        with open(sim_log, "w") as log:
            result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=timeout or args.timeout)
        status = result.returncode
    except subprocess.TimeoutExpired:
        return False, f"timed out after {timeout or args.timeout:.0f} s", time.time() - start
    with open(sim_log, errors="replace") as log:
        text = log.read()
    if "TEST PASSED" not in text:
        reason = last_line(text, "TEST FAILED") or last_line(text, "%Error") or \
            f"no verdict from the testbench (exit {status})"
        return False, reason, time.time() - start
    if status != 0:
        return False, f"testbench exit status {status}", time.time() - start

    # Judge the outputs
    if not os.path.isfile(args.checker):
        return False, f"checker {args.checker} not found", time.time() - start
    check_log = os.path.join(out_dir, "check.log")
    try:
        with open(check_log, "w") as log:
            result = subprocess.run([sys.executable, args.checker, case_dir, out_dir],
                                    stdout=log, stderr=subprocess.STDOUT,
                                    timeout=timeout or args.timeout)
    except subprocess.TimeoutExpired:
        return False, "checker timed out", time.time() - start
    with open(check_log, errors="replace") as log:
        lines = [line.strip() for line in log if line.strip()]
    verdict = lines[-1] if lines else "checker printed nothing"
    return result.returncode == 0, verdict, time.time() - start


def main():
    parser = argparse.ArgumentParser(description="Run top-level cases on one testbench build")
    parser.add_argument("cases_given", nargs="*", metavar="case",
                        help="case names or directories, run after the list")
    parser.add_argument("--sim", required=True, help="compiled testbench binary")
    parser.add_argument("--list", action="append", default=[], help="test list file")
    parser.add_argument("--build", "--out", dest="out", required=True,
                        help="folder for generated cases and run outputs")
    parser.add_argument("--cases", action="append", default=[],
                        help="folder searched for case names (dv/tests/cases is searched last)")
    parser.add_argument("--checker", default=CHECKER, help="case checker script")
    parser.add_argument("--timeout", type=float, default=600.0, help="seconds per test")
    parser.add_argument("--seed", type=int, default=1, help="seed unless a list entry sets one")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="tests run at once (default: one per CPU it may use)")
    parser.add_argument("--plusarg", dest="plusargs", action="append", default=[],
                        help="plusarg given to every test, such as +max_cycles=100000")
    parser.add_argument("--no-generate", dest="generate", action="store_false",
                        help="do not call the case generator for cases not found")
    args = parser.parse_args()
    args.sim = os.path.abspath(args.sim)
    args.cases = [os.path.abspath(c) for c in args.cases] + [CASES]

    entries = []
    for path in args.list:
        entries += parse_list(path)
    entries += [(name, [], None) for name in args.cases_given]
    if not entries:
        print("no tests given")
        print("0 passed, 0 failed")
        return 1
    if not os.access(args.sim, os.X_OK):
        print(f"testbench binary {args.sim} not found")
        print(f"0 passed, {len(entries)} failed")
        return 1
    os.makedirs(args.out, exist_ok=True)

    # Generate the cases that are not committed
    missing = sorted({name for name, _, _ in entries if find_case(name, args.cases) is None
                      and not name.startswith("random_")})
    if missing and args.generate:
        generated = os.path.abspath(os.path.join(args.out, "gen"))
        print(f"generating {len(missing)} cases into {generated}", flush=True)
        for name in missing:
            result = subprocess.run([sys.executable, GENERATOR, "--out", generated, name])
            if result.returncode != 0:
                print(f"case generator failed on {name} (exit {result.returncode})", flush=True)
        args.cases.insert(0, generated)

    # Run every entry and report each as it ends
    passed = failed = 0
    done = 0
    print(f"running {len(entries)} tests, {args.jobs} at a time", flush=True)
    with ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
        futures = {pool.submit(run_case, args, *entry): entry for entry in entries}
        for future in as_completed(futures):
            name = " ".join([futures[future][0]] + futures[future][1])
            ok, reason, seconds = future.result()
            done += 1
            if ok:
                passed += 1
            else:
                failed += 1
            verdict = "PASS" if ok else "FAIL"
            print(f"[{done}/{len(entries)}] {verdict} {name} ({seconds:.1f} s): {reason}",
                  flush=True)

    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
