#!/usr/bin/env python3
# Radar chain case runner

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
GENERATOR = os.path.join(ROOT, "dv", "rdr", "model", "gen_cases.py")

CYCLE_TOLERANCE = 0.03
REFERENCE_BUDGET = 32768
REFERENCE_SHAPE = {"n": 64, "rb": 64, "d": 32, "c": 4, "cplx": 1, "g": 2, "t": 8, "dir": 3}
FFT_EXTRA_LATENCY = 40
WRITE_LATENCY = 40


def parse_list(path):
    """Return (name, plusargs, timeout) for every entry of a case list."""
    entries = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            plusargs = []
            timeout = None
            for word in words[1:]:
                if word.startswith("+"):
                    plusargs.append(word)
                elif word.startswith("timeout="):
                    timeout = float(word.split("=", 1)[1])
                else:
                    sys.exit(f"{path}:{number}: cannot parse '{word}'")
            entries.append((words[0], plusargs, timeout))
    return entries


def case_folder(folder):
    """Give the folder holding script.txt, which is the folder or one level below it."""
    if os.path.isfile(os.path.join(folder, "script.txt")):
        return folder
    if os.path.isdir(folder):
        for name in sorted(os.listdir(folder)):
            inner = os.path.join(folder, name)
            if os.path.isfile(os.path.join(inner, "script.txt")):
                return inner
    return None


def generate(args, name, label):
    """Generate one case into its own folder; return (folder, error text)."""
    if os.path.isdir(name) and case_folder(name):
        return os.path.abspath(case_folder(name)), ""
    out = os.path.abspath(os.path.join(args.out, "cases", label))
    shutil.rmtree(out, ignore_errors=True)
    os.makedirs(out)
    result = subprocess.run([sys.executable, args.generator, name, "--out", out],
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, cwd=ROOT)
    with open(os.path.join(out, "gen.log"), "w") as log:
        log.write(result.stdout)
    folder = case_folder(out)
    if result.returncode != 0 or folder is None:
        last = result.stdout.strip().splitlines()[-1:] or ["no output"]
        return None, f"case generator failed (exit {result.returncode}): {last[0]}"
    return folder, ""


def fields(line):
    """Turn the key=value words of a testbench line into a dictionary."""
    values = {}
    for key, value in re.findall(r"(\w+)=(\S+)", line):
        if "," in value:
            values[key] = [int(v) for v in value.split(",")]
        else:
            try:
                values[key] = int(value)
            except ValueError:
                values[key] = value
    return values


def run_case(args, name, plusargs, timeout):
    """Generate and run one case; return a result dictionary."""
    start = time.time()
    shown = os.path.basename(name.rstrip("/")) if os.path.isdir(name) else name
    result = {"name": " ".join([shown] + plusargs), "passed": False, "statuses": [],
              "regions": None, "reason": ""}
    # Give each list entry its own folder, so one case run at two seeds never shares one
    label = os.path.basename(name.rstrip("/")) + "".join(
        "_" + w.lstrip("+").replace("=", "") for w in plusargs if w.startswith("+seed="))
    folder, problem = generate(args, name, label)
    if folder is None:
        result["reason"] = problem
        result["seconds"] = time.time() - start
        return result

    # Run the simulation
    out_dir = os.path.abspath(os.path.join(args.out, "run", label))
    shutil.rmtree(out_dir, ignore_errors=True)
    os.makedirs(out_dir)
    seed = args.seed
    for word in plusargs:
        if word.startswith("+seed="):
            seed = int(word.split("=", 1)[1])
    command = [args.sim, f"+case={folder}", f"+seed={seed}", "+verilator+rand+reset+2",
               f"+verilator+seed+{seed}"]
    command += args.plusargs + [w for w in plusargs if not w.startswith("+seed=")]
    sim_log = os.path.join(out_dir, "sim.log")
    try:
        with open(sim_log, "w") as log:
            process = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, cwd=out_dir,
                                     timeout=timeout or args.timeout)
        status = process.returncode
    except subprocess.TimeoutExpired:
        result["reason"] = f"timed out after {timeout or args.timeout:.0f} s"
        result["seconds"] = time.time() - start
        return result

    # Collect the verdict and the lines the targets need
    with open(sim_log, errors="replace") as log:
        lines = log.read().splitlines()
    verdict = ""
    for line in lines:
        if "STATUS frame=" in line:
            result["statuses"].append(fields(line))
        elif "REGIONS words=" in line:
            result["regions"] = fields(line)
        elif "TEST PASSED" in line or "TEST FAILED" in line:
            verdict = line.split("] ", 1)[-1].strip()
    if verdict == "TEST PASSED" and status == 0:
        result["passed"] = True
        result["reason"] = verdict
    elif verdict:
        result["reason"] = verdict if status == 0 else f"{verdict} (exit {status})"
    else:
        errors = [line.strip() for line in lines if "%Error" in line]
        result["reason"] = errors[0] if errors else f"no verdict from the testbench (exit {status})"
    result["seconds"] = time.time() - start
    return result


def reference(status):
    return all(status.get(key) == value for key, value in REFERENCE_SHAPE.items())


def report_targets(results):
    """Print the target figures and return the number of missed targets."""
    missed = 0
    print("\nframe cycles against the model (target within 3%, passed cases only)")
    print(f"{'case':32} {'frame':>5} {'measured':>9} {'model':>9} {'error':>7}  passes R,D,C,A")
    frames = 0
    for result in results:
        if not result["passed"]:
            continue
        for status in result["statuses"]:
            cycles = status.get("cyc", [0, 0, 0, 0])
            model = status.get("model", [0, 0, 0, 0])
            measured = max(cycles[2], cycles[3])
            predicted = max(model[2], model[3])
            if predicted <= 0:
                print(f"{result['name'][:32]:32} {status.get('frame', '?'):>5} {measured:>9} "
                      f"{'none':>9} {'':>7}  no model prediction, not judged")
                missed += 1
                continue
            error = (measured - predicted) / predicted
            frames += 1
            mark = "" if abs(error) <= CYCLE_TOLERANCE else "  MISSED"
            if mark:
                missed += 1
            per_pass = ",".join(f"{(c - m) / m:+.1%}" if m else "n/a"
                                for c, m in zip(cycles, model))
            print(f"{result['name'][:32]:32} {status.get('frame', '?'):>5} {measured:>9} "
                  f"{predicted:>9} {error:>+7.1%}  {per_pass}{mark}")
    if frames == 0:
        print("no frame with a status record and a model prediction")
        missed += 1

    # Bit-exact outputs
    checked = [r for r in results if r["regions"] and r["regions"].get("words", 0) > 0]
    exact = [r for r in checked if r["regions"].get("mismatched", 1) == 0]
    print(f"\nbit-exact: {len(exact)} of {len(checked)} cases with expected memory regions")
    missed += len(checked) - len(exact)

    # Reference frame budget and angle pass bound
    print(f"\nreference frame: range, Doppler, map and CFAR passes within {REFERENCE_BUDGET} "
          "cycles, angle pass within one record per NA cycles plus one tail")
    seen = 0
    for result in results:
        for status in result["statuses"]:
            if not reference(status):
                continue
            seen += 1
            cycles = status["cyc"]
            na = status["na"]
            written = status.get("written", 0)
            tail = na + (na + FFT_EXTRA_LATENCY) + WRITE_LATENCY
            angle_bound = written * na + tail
            angle = cycles[3] - cycles[2]
            budget_ok = cycles[2] <= REFERENCE_BUDGET
            angle_ok = angle <= angle_bound
            missed += (not budget_ok) + (not angle_ok)
            print(f"{result['name'][:32]:32} frame {status['frame']}: CFAR end {cycles[2]} of "
                  f"{REFERENCE_BUDGET} {'met' if budget_ok else 'MISSED'}; angle end "
                  f"{angle:+d} after CFAR, bound {angle_bound} ({written} records x {na} + "
                  f"tail {tail}) {'met' if angle_ok else 'MISSED'}")
    if seen == 0:
        print("no reference frame ran to its status record")
        missed += 1
    return missed


def main():
    parser = argparse.ArgumentParser(description="Run radar chain cases on one testbench build")
    parser.add_argument("cases_given", nargs="*", metavar="case",
                        help="case names or case folders, run after the lists")
    parser.add_argument("--sim", required=True, help="compiled testbench binary")
    parser.add_argument("--list", action="append", default=[], help="case list file")
    parser.add_argument("--build", "--out", dest="out", required=True,
                        help="folder for generated cases and run outputs")
    parser.add_argument("--generator", default=GENERATOR, help="case generator script")
    parser.add_argument("--targets", action="store_true",
                        help="report cycles, bit-exact counts and the reference frame budget")
    parser.add_argument("--timeout", type=float, default=1200.0, help="seconds per case")
    parser.add_argument("--seed", type=int, default=1, help="seed unless a list entry sets one")
    parser.add_argument("--jobs", type=int, default=2, help="cases run at once")
    parser.add_argument("--plusarg", dest="plusargs", action="append", default=[],
                        help="plusarg given to every case, such as +watchdog=4000000")
    args = parser.parse_args()
    args.sim = os.path.abspath(args.sim)
    args.generator = os.path.abspath(args.generator)

    entries = []
    for path in args.list:
        entries += parse_list(path)
    entries += [(name, [], None) for name in args.cases_given]
    if not entries:
        print("no cases given")
        print("0 passed, 0 failed")
        return 1
    if not os.access(args.sim, os.X_OK):
        print(f"testbench binary {args.sim} not found")
        print(f"0 passed, {len(entries)} failed")
        return 1
    os.makedirs(args.out, exist_ok=True)

    # Run every case and report each as it ends
    print(f"running {len(entries)} cases, {args.jobs} at a time", flush=True)
    results = []
    passed = failed = 0
    with ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
        futures = [pool.submit(run_case, args, *entry) for entry in entries]
        for future in as_completed(futures):
            result = future.result()
            results.append(result)
            if result["passed"]:
                passed += 1
            else:
                failed += 1
            verdict = "PASS" if result["passed"] else "FAIL"
            print(f"[{passed + failed}/{len(entries)}] {verdict} {result['name']} "
                  f"({result['seconds']:.1f} s): {result['reason']}", flush=True)

    order = {" ".join([os.path.basename(name.rstrip("/")) if os.path.isdir(name) else name] +
                      plusargs): i for i, (name, plusargs, _) in enumerate(entries)}
    results.sort(key=lambda r: order.get(r["name"], len(order)))
    missed = report_targets(results) if args.targets else 0
    if args.targets:
        print(f"\n{missed} targets missed")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and missed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
