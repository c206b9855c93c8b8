#!/usr/bin/env python3
"""Run every SymbiYosys proof of dv/formal and print a summary table.

Each .sby file here proves one block; its tasks are parameter sets. A task of `mode prove`
passes as PROVED (complete: induction closed) only when sby ends with status PASS; a task of
`mode bmc` that ends PASS is reported BOUNDED with its depth (no counterexample up to that
depth; never called proved). FAIL, ERROR, UNKNOWN, a time-out, a missing status or a missing
tool fails the run. A line `# known-fail: <task> <reason>` of a .sby file names a task that
is expected to fail (a known issue of the design): it is run, reported KNOWNFAIL when it
fails and fails the run when it passes (the known issue is then gone).
Usage: run_formal.py --build BUILD [--jobs N] [--timeout S] [--select RE]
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


def mode_of(sby, task):
    """(mode, depth) of a task: the [options] mode and depth lines, with task prefixes."""
    mode, depth = "prove", 0
    in_opts = False
    for line in sby.read_text().splitlines():
        line = line.strip()
        if line.startswith("["):
            in_opts = line == "[options]"
            continue
        if not in_opts or not line:
            continue
        if ":" in line.split()[0]:
            prefix, line = line.split(":", 1)
            if task not in prefix.split():
                continue
            line = line.strip()
        words = line.split()
        if words[0] == "mode":
            mode = words[1]
        elif words[0] == "depth":
            depth = int(words[1])
    return mode, depth


def known_fails(sby):
    """Tasks named by `# known-fail: <task> <reason>` lines."""
    return {m.group(1): m.group(2).strip()
            for m in re.finditer(r"^#\s*known-fail:\s*(\S+)\s*(.*)$", sby.read_text(), re.M)}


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
    mode, bound = mode_of(sby, task)
    if status == "PASS":
        status = "PROVED" if mode == "prove" else "BOUNDED"
        if mode == "bmc":
            depth = bound
    known = known_fails(sby)
    if task in known:
        status = "KNOWNFAIL" if status == "FAIL" else f"{status}!"
    return name, asserts, engine_of(sby), depth, status, seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", required=True, help="build folder for the proof folders")
    parser.add_argument("--jobs", type=int, default=2, help="proofs run at once")
    parser.add_argument("--timeout", type=int, default=600, help="seconds per proof")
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

    header = (f"{'block':32} {'props':>5}  {'engine':16} {'depth':>5}  {'result':9} "
              f"{'seconds':>7}")
    print(header)
    print("-" * len(header))
    failed = proved = bounded = known = 0
    for name, asserts, engine, depth, status, seconds in results:
        print(f"{name:32} {asserts:5d}  {engine:16} {depth:5d}  {status:9} {seconds:7.1f}")
        if status == "PROVED":
            proved += 1
        elif status == "BOUNDED":
            bounded += 1
        elif status == "KNOWNFAIL":
            known += 1
        else:
            failed += 1
    print("-" * len(header))
    print("depth: the last frame of a proof (PROVED) or the bound checked (BOUNDED)")
    print(f"formal: {proved} proved, {bounded} bounded, {known} known failures, {failed} "
          f"failed, {total:.0f} s")
    if failed:
        print("FAIL formal")
        return 1
    print("PASS formal")
    return 0


if __name__ == "__main__":
    sys.exit(main())
