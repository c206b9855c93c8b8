#!/usr/bin/env python3
"""Run the self-checking test suite and print one line per test and a closing summary.

Tests are listed in dv/suite/tests.txt, one per line: `name | command` (run from the
repository root with BUILD, VERILATOR and PYTHON in the environment). Lines whose name starts
with `@` are build steps: they run first, side by side (--build-jobs at a time), and a failed
step fails every test (the suite reports it as a failure of its own). A test passes when its
command exits 0 and prints a line starting with "PASS". A test that fails and is named in the
known-issues list of README.md (a line containing `test:<name>`) is reported as a known
failure and does not fail the suite; every other failure, a crash or a time-out does.
"""
import argparse
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def read_tests(path, select):
    tests = []
    with open(path, encoding="utf-8") as f:
        for line in f:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, cmd = [part.strip() for part in line.split("|", 1)]
            if select and not re.search(select, name):
                continue
            tests.append((name, cmd))
    return tests


def read_known_failures(readme):
    known = set()
    with open(readme, encoding="utf-8") as f:
        for line in f:
            known.update(re.findall(r"`test:([\w.\-]+)`", line))
    return known


def run_one(test, env, logdir, timeout, need_pass=True):
    name, cmd = test
    log = os.path.join(logdir, name.lstrip("@") + ".log")
    start = time.time()
    try:
        proc = subprocess.run(cmd, shell=True, cwd=ROOT, env=env, timeout=timeout,
                              stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        out = proc.stdout
        ok = proc.returncode == 0 and (not need_pass or re.search(r"^PASS", out, re.M))
        why = "" if ok else f"exit {proc.returncode}"
    except subprocess.TimeoutExpired as exc:
        out = exc.stdout.decode() if isinstance(exc.stdout, bytes) else (exc.stdout or "")
        ok, why = False, f"time-out after {timeout} s"
    ok = bool(ok)
    with open(log, "w", encoding="utf-8") as f:
        f.write(out)
    if not ok:
        fails = [l for l in out.splitlines() if l.startswith("FAIL")]
        if fails:
            why = fails[-1]
    perf = [l for l in out.splitlines() if l.startswith("PERF")]
    return name, ok, why, time.time() - start, perf


def main():
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("--build", default="build")
    ap.add_argument("--verilator", default="verilator")
    ap.add_argument("--python", default="python3")
    ap.add_argument("--jobs", type=int, default=max(1, min(8, os.cpu_count() or 1)))
    ap.add_argument("--timeout", type=int, default=900)
    ap.add_argument("--build-jobs", type=int, default=4, help="build steps at a time")
    ap.add_argument("--no-build", action="store_true",
                    help="skip the build steps (models already built in --build)")
    ap.add_argument("--select", default="", help="regular expression on test names")
    args = ap.parse_args()

    env = dict(os.environ, BUILD=os.path.abspath(args.build), VERILATOR=args.verilator,
               PYTHON=args.python)
    logdir = os.path.join(args.build, "suite")
    os.makedirs(logdir, exist_ok=True)
    entries = read_tests(os.path.join(ROOT, "dv", "suite", "tests.txt"), "")
    steps = [e for e in entries if e[0].startswith("@") and not args.no_build]
    tests = [e for e in entries
             if not e[0].startswith("@") and (not args.select or re.search(args.select, e[0]))]
    known = read_known_failures(os.path.join(ROOT, "README.md"))
    if not tests:
        print("FAIL suite: no tests selected")
        print("0 passed, 1 failed")
        return 1

    passed = failed = known_failed = 0
    # Build steps are independent models: they run side by side (each with the build threads
    # its own command gives), all of them before the first test.
    with ThreadPoolExecutor(max_workers=max(1, min(args.build_jobs, len(steps) or 1))) as pool:
        for name, ok, why, secs, _ in pool.map(
                lambda s: run_one(s, env, logdir, args.timeout, need_pass=False), steps):
            print(f"{'BUILD' if ok else 'FAIL '} {name:32s} {secs:6.1f} s  {why}")
            if not ok:
                failed += 1
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for name, ok, why, secs, perf in pool.map(
                lambda t: run_one(t, env, logdir, args.timeout), tests):
            if ok:
                passed += 1
                note = " (listed as a known issue: remove it from the list)" \
                    if name in known else ""
                print(f"PASS  {name:32s} {secs:6.1f} s{note}")
                for line in perf:
                    print(f"      {line}")
            elif name in known:
                failed += 1
                known_failed += 1
                print(f"KNOWN {name:32s} {secs:6.1f} s  {why}")
            else:
                failed += 1
                print(f"FAIL  {name:32s} {secs:6.1f} s  {why}")
    unexpected = failed - known_failed
    print(f"{passed} passed, {failed} failed ({known_failed} known issues, "
          f"{unexpected} unexpected)")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
