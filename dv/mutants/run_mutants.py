#!/usr/bin/env python3
"""Run the one-line RTL mutants of dv/mutants/mutants.tsv against their tests.

Each mutant is applied to a copy of the repository's rtl/, dv/, syn/, sw/ and Makefile in
BUILD/<id>/src: the recorded line must hold the old text exactly once, else the mutant is
an error. The test column names one test of dv/suite/tests.txt or a chain "unit>core": the
first test is built there (its unit testbench, or the core of its configuration) and run;
only when the mutant survives it is the next test of the chain built and run (a mutant in
a unit with a unit testbench runs there first and on the whole core only if it survives).
A mutant is killed only when a test fails through its own checks: a FAIL line, an
assertion or the testbench's cycle watchdog. A build error, a wall-clock time-out or a test
that passes is not a kill. Builds run in parallel (--builds at once, each with --vjobs
threads), test runs --sims at once. Mutants marked waived or equivalent in the table are
applied and run too, and reported in their own column.
Prints one line per mutant and the summary "mutants: N killed, N survived, N waived, N
error"; exits non-zero when any mutant survives unwaived or ends in error.
"""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
TESTS = ROOT / "dv" / "suite" / "tests.txt"
COPY = ("rtl", "dv", "syn", "sw", "Makefile")
COLUMNS = ("id", "file", "line", "kind", "config", "test", "old", "new", "note")


def read_table(path):
    rows = []
    for num, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"FAIL mutants: {path.name}:{num}: {len(fields)} columns, "
                             f"expected {len(COLUMNS)}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def read_tests(path):
    tests = {}
    for line in path.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            name, cmd = [part.strip() for part in line.split("|", 1)]
            tests[name] = cmd
    return tests


def build_command(test_cmd, tests):
    """The build step of a test: its unit testbench target, or the core of its config."""
    match = re.search(r"\brun-(\S+)", test_cmd)
    if match:
        # A run target with a run kind (run-tb_x_mgmt_amo) runs the binary of its testbench
        # (build-tb_x_mgmt): the longest build target that make knows
        target = match.group(1)
        while True:
            probe = subprocess.run(["make", "-n", "--no-print-directory", "build-" + target,
                                    "BUILD=build"], cwd=ROOT, stdout=subprocess.DEVNULL,
                                   stderr=subprocess.DEVNULL, check=False)
            if probe.returncode == 0 or "_" not in target:
                break
            target = target.rsplit("_", 1)[0]
        return test_cmd.replace(match.group(0), "build-" + target, 1)
    match = re.search(r"--cfg (app|mgmt)\b", test_cmd)
    if match:
        return tests["@build." + match.group(1)]
    return None


def apply_mutant(src, mut):
    path = src / mut["file"]
    lines = path.read_text().split("\n")
    num = int(mut["line"])
    if num < 1 or num > len(lines):
        return f"line {num} is past the end of {mut['file']}"
    count = lines[num - 1].count(mut["old"])
    if count != 1:
        return f"old text found {count} times on {mut['file']}:{num}"
    lines[num - 1] = lines[num - 1].replace(mut["old"], mut["new"], 1)
    path.write_text("\n".join(lines))
    return ""


def run(cmd, cwd, env, timeout, log):
    """Runs a shell command; returns (exit code or None on time-out, output)."""
    try:
        proc = subprocess.run(cmd, shell=True, cwd=cwd, env=env, timeout=timeout, text=True,
                              stdout=subprocess.PIPE, stderr=subprocess.STDOUT, check=False,
                              start_new_session=True)
        out, code = proc.stdout, proc.returncode
    except subprocess.TimeoutExpired as exc:
        out = exc.stdout.decode() if isinstance(exc.stdout, bytes) else (exc.stdout or "")
        code = None
    log.write_text(out)
    return code, out


def classify(code, out, work):
    """killed / survived / timeout / error for a finished test run."""
    if code is None:
        return "timeout", "wall-clock time-out"
    if code == 0 and re.search(r"^PASS", out, re.M):
        return "survived", "test passed"
    if re.search(r"exit code 124\b|timed out after", out):
        return "timeout", "time-out inside the test"
    if re.search(r"exit code 13[2-9]\b|Segmentation fault|core dumped", out):
        return "error", "the model crashed"
    if re.search(r"no PASS/FAIL line", out):
        # The model stopped without its own verdict: a kill only when an assertion stopped
        # it (its message is in the simulation log), else a crash.
        for log in sorted((work / "build").rglob("*.log")):
            match = re.search(r"Assertion failed[^\n]*", log.read_text(errors="replace"))
            if match:
                return "killed", match.group(0)[:90]
        return "error", "model stopped without a verdict or an assertion"
    for pattern, why in ((r"Assertion failed[^\n]*", None), (r"^FAIL[^\n]*", None),
                         (r"^%Error[^\n]*", None)):
        match = re.search(pattern, out, re.M)
        if match:
            return "killed", match.group(0)[:90]
    return "error", f"exit {code} without a FAIL line"


def run_mutant(mut, args, tests, build_slots, sim_slots):
    start = time.monotonic()
    work = pathlib.Path(args.build).resolve() / mut["id"]
    src = work / "src"
    if work.exists():
        shutil.rmtree(work)
    src.mkdir(parents=True)
    for item in COPY:
        if (ROOT / item).is_dir():
            shutil.copytree(ROOT / item, src / item, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(ROOT / item, src / item)
    why = apply_mutant(src, mut)
    if why:
        return mut, "error", why, time.monotonic() - start
    chain = mut["test"].split(">")
    missing = [t for t in chain if t not in tests]
    if missing:
        return mut, "error", f"test {missing[0]} not in tests.txt", time.monotonic() - start
    env = dict(os.environ, BUILD=str(work / "build"), VERILATOR=args.verilator,
               PYTHON=args.python, DV_VJOBS=str(args.vjobs))
    if args.cxx_opt:
        # Command-line make variables reach the make that Verilator starts: the C++ of a
        # unit testbench is compiled at this level (build time over simulation speed). A core
        # model keeps the level of dv/tests/tests.mk (DV_OPT_FAST, -O1), which its build
        # passes on the command line of Verilator's make, where it takes precedence.
        env["MAKEFLAGS"] = f"OPT_FAST={args.cxx_opt} OPT_GLOBAL={args.cxx_opt}"
    if args.ccache:
        # A mutant changes one module: the C++ of every other module is the same as in the
        # other copies, so a compiler cache shared by the copies (paths made relative to
        # the build folder) compiles only what changed.
        env["OBJCACHE"] = "ccache"
        env["CCACHE_DIR"] = str(pathlib.Path(args.build).resolve() / "ccache")
        env["CCACHE_BASEDIR"] = str(pathlib.Path(args.build).resolve())
        env["CCACHE_NOHASHDIR"] = "1"
    built = set()
    result, why, steps = "survived", "test passed", []
    if args.stages:
        chain = chain[:args.stages]
    for stage, test in enumerate(chain):
        test_cmd = tests[test]
        build_cmd = build_command(test_cmd, tests)
        if build_cmd is None:
            return mut, "error", f"no build step for {test}", time.monotonic() - start
        if build_cmd not in built:
            # A core build uses --vjobs threads (DV_VJOBS of dv/tests/tests.mk), a
            # unit-testbench build the two of its make file; --builds of them at once.
            with build_slots:
                code, _ = run(build_cmd, src, env, args.build_timeout,
                              work / f"build{stage}.log")
            if code != 0:
                why = "build time-out" if code is None else f"build error (see build{stage}.log)"
                return mut, "error", why, time.monotonic() - start
            built.add(build_cmd)
        with sim_slots:
            code, out = run(test_cmd, src, env, args.test_timeout, work / f"test{stage}.log")
        result, why = classify(code, out, work)
        steps.append(f"{test}: {result}")
        if result != "survived":
            break
    if len(chain) > 1:
        why = f"{why} [{'; '.join(steps)}]"
    if result == "survived" and mut["note"].startswith(("waived", "equivalent")):
        result = "waived"
        why = mut["note"][:90]
    if not args.keep and result == "killed":
        # The models are large; the logs stay.
        for obj in [d for d in (work / "build").rglob("obj*") if d.is_dir()]:
            shutil.rmtree(obj, ignore_errors=True)
    return mut, result, why, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", required=True, help="folder for the mutant copies")
    parser.add_argument("--jobs", type=int, default=4, help="mutants run at once")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--python", default="python3")
    parser.add_argument("--select", default="", help="regex on mutant ids")
    parser.add_argument("--sims", type=int, default=2, help="test runs at once")
    parser.add_argument("--builds", type=int, default=2, help="builds at once")
    parser.add_argument("--stages", type=int, default=0,
                        help="run only the first N tests of each chain (0: all); a check of "
                             "the machinery, not a result: a survivor of a cut chain fails")
    parser.add_argument("--first", default="", help="comma-separated ids to run first")
    parser.add_argument("--build-timeout", type=int, default=1800, help="seconds per build")
    parser.add_argument("--test-timeout", type=int, default=1200, help="seconds per test")
    parser.add_argument("--vjobs", type=int, default=int(os.environ.get("DV_VJOBS") or 2),
                        help="build threads of a core model (DV_VJOBS; 0: every core)")
    parser.add_argument("--keep", action="store_true", help="keep the builds of kills")
    parser.add_argument("--cxx-opt", default="-O0",
                        help="C++ optimization of the unit-testbench models ('' for its default; "
                             "a core model keeps DV_OPT_FAST of dv/tests/tests.mk)")
    parser.add_argument("--no-ccache", dest="ccache", action="store_false",
                        help="compile without ccache (used when it is installed)")
    args = parser.parse_args()
    if args.ccache and shutil.which("ccache") is None:
        print("mutants: ccache not found, every model compiled in full")
        args.ccache = False

    if shutil.which(args.verilator.split()[0]) is None:
        print(f"FAIL mutants: {args.verilator} not found")
        return 1
    muts = [m for m in read_table(TABLE) if re.search(args.select, m["id"])]
    if not muts:
        print("FAIL mutants: no mutant selected")
        return 1
    tests = read_tests(TESTS)
    # Every selected mutant must apply to this tree before anything is built: a line that
    # moved or changed (the RTL edited since the table was written) fails the run at once,
    # with every such row named.
    stale = []
    for mut in muts:
        path = ROOT / mut["file"]
        if not path.is_file():
            stale.append(f"{mut['id']}: {mut['file']} does not exist")
            continue
        lines = path.read_text().split("\n")
        num = int(mut["line"])
        count = lines[num - 1].count(mut["old"]) if 1 <= num <= len(lines) else 0
        if count != 1:
            where = [str(i + 1) for i, text in enumerate(lines) if mut["old"] in text]
            stale.append(f"{mut['id']}: old text found {count} times on {mut['file']}:{num}"
                         f" (on lines {', '.join(where) or 'none'} of the file)")
        for test in mut["test"].split(">"):
            if test not in tests:
                stale.append(f"{mut['id']}: test {test} not in tests.txt")
    if stale:
        for why in stale:
            print(f"DOES NOT APPLY {why}")
        print(f"FAIL mutants: {len(stale)} rows of mutants.tsv do not apply to this tree")
        return 1
    build_slots = threading.Semaphore(args.builds)
    sim_slots = threading.Semaphore(args.sims)
    start = time.monotonic()
    counts = {"killed": 0, "survived": 0, "waived": 0, "timeout": 0, "error": 0}
    # Unit-testbench mutants first: their builds are short, and their tests then run beside
    # the core builds.
    first = [x for x in args.first.split(",") if x]
    muts.sort(key=lambda m: (0 if "unit" in m["config"] else 1,
                             first.index(m["id"]) if m["id"] in first else len(first)))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_mutant, m, args, tests, build_slots, sim_slots) for m in muts]
        for future in concurrent.futures.as_completed(futures):
            mut, result, why, secs = future.result()
            counts[result] += 1
            print(f"{result.upper():9} {mut['id']:4} {mut['test']:32} {secs:6.0f} s  {why}",
                  flush=True)
    total = time.monotonic() - start
    print(f"mutants: {counts['killed']} killed, {counts['survived']} survived, "
          f"{counts['waived']} waived, {counts['timeout'] + counts['error']} error "
          f"({counts['timeout']} time-out), {total:.0f} s")
    bad = counts["survived"] + counts["timeout"] + counts["error"]
    print("FAIL mutants" if bad else "PASS mutants")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
