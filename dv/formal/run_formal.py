#!/usr/bin/env python3
"""Run every SymbiYosys proof of dv/formal and print a summary table.

Each .sby file here proves one block; its tasks are parameter sets. A proof passes only when
sby ends with status PASS; FAIL, ERROR, UNKNOWN, a time-out, a missing status or a missing
tool fails the run. Usage: run_formal.py --build BUILD [--jobs N] [--timeout S] [--select RE]
"""

import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent


def sby_tasks(sby):
    """Task names of one .sby file ([''] when it has no [tasks] section)."""
    tasks = []
    in_tasks = False
    for line in sby.read_text().splitlines():
        line = line.strip()
        if line.startswith("["):
            in_tasks = line == "[tasks]"
            continue
        if in_tasks and line and not line.startswith("#"):
            tasks.append(line.split()[0])
    return tasks or [""]


def engine_of(sby):
    text = sby.read_text()
    match = re.search(r"^\[engines\]\s*\n\s*([^\n]+)", text, re.M)
    return match.group(1).strip() if match else "?"


def run_one(sby, task, build, timeout):
    name = sby.stem + (f"_{task}" if task else "")
    workdir = build / name
    cmd = ["sby", "-f", "-d", str(workdir), sby.name] + ([task] if task else [])
    start = time.monotonic()
    try:
        proc = subprocess.run(cmd, cwd=HERE, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, timeout=timeout, check=False)
        out = proc.stdout
        timed_out = False
    except subprocess.TimeoutExpired:
        out = ""
        timed_out = True
    seconds = time.monotonic() - start
    status = "TIMEOUT" if timed_out else "MISSING"
    status_file = workdir / "status"
    if not timed_out and status_file.exists():
        words = status_file.read_text().split()
        status = words[0] if words else "MISSING"
    if not timed_out and re.search(r"DONE \(PASS, rc=0\)", out) is None and status == "PASS":
        status = "ERROR"
    asserts = 0
    prep = workdir / "model" / "design_prep.il"
    if prep.exists():
        asserts = len(re.findall(r"^\s*cell \$assert ", prep.read_text(), re.M))
    depth = 0
    log = workdir / "logfile.txt"
    if log.exists():
        frames = [int(f) for f in re.findall(r"in frame (\d+)", log.read_text())]
        depth = max(frames) if frames else 0
    # A proof with no assertion proves nothing.
    if status == "PASS" and asserts == 0:
        status = "NOASSERT"
    return name, asserts, engine_of(sby), depth, status, seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", required=True, help="build folder for the proof folders")
    parser.add_argument("--jobs", type=int, default=2, help="proofs run at once")
    parser.add_argument("--timeout", type=int, default=240, help="seconds per proof")
    parser.add_argument("--select", default="", help="regex on <block>_<task>")
    args = parser.parse_args()

    for tool in ("sby", "yosys", "yosys-abc"):
        if shutil.which(tool) is None:
            print(f"FAIL formal: {tool} not found")
            return 1
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    jobs = []
    for sby in sorted(HERE.glob("*.sby")):
        for task in sby_tasks(sby):
            name = sby.stem + (f"_{task}" if task else "")
            if re.search(args.select, name):
                jobs.append((sby, task))
    if not jobs:
        print("FAIL formal: no proof selected")
        return 1

    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda j: run_one(j[0], j[1], build, args.timeout), jobs))
    total = time.monotonic() - start

    header = f"{'block':28} {'props':>5}  {'engine':10} {'depth':>5}  {'result':8} {'seconds':>7}"
    print(header)
    print("-" * len(header))
    failed = 0
    for name, asserts, engine, depth, status, seconds in results:
        print(f"{name:28} {asserts:5d}  {engine:10} {depth:5d}  {status:8} {seconds:7.1f}")
        if status != "PASS":
            failed += 1
    print("-" * len(header))
    print(f"formal: {len(results) - failed} proved, {failed} not proved, {total:.0f} s")
    if failed:
        print("FAIL formal")
        return 1
    print("PASS formal")
    return 0


if __name__ == "__main__":
    sys.exit(main())
