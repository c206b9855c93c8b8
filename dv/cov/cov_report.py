#!/usr/bin/env python3
"""Run top-level tests on the coverage model, merge their coverage and print the report.

The coverage model (make -f dv/cov/cov.mk dv-build-cov-app / dv-build-cov-mgmt) sits where
dv/scripts/run_test.py looks for a model: <build>/obj_app or <build>/obj_mgmt. Each test runs
through run_test.py unchanged (same compile, Spike run, simulation and commit comparison),
with --tag cov and the plusarg +verilator+coverage+file+<its folder>/coverage.dat, so that
parallel runs write separate files. Tests:
  NAME ...          programs run like the suite does (--max-cycles 300000, default plusargs)
  --suite REGEX     also every run_test.py line of dv/suite/tests.txt whose name matches and
                    which runs the chosen configuration (not --spike-only), with its own
                    plusargs and flags
Only passing runs count: the coverage files of the passing tests are merged with
verilator_coverage --write into <build>/cov_<cfg>/merged.dat, and the report (per covergroup
and per coverpoint or cross: bins hit / bins total, then every unhit bin) is printed and
written to <build>/cov_<cfg>/report.txt. The exit status is 0 only when every test passed,
every passing run wrote its coverage file and the merge worked.
"""
import argparse
import os
import re
import shlex
import shutil
import subprocess
import sys
from collections import OrderedDict
from concurrent.futures import ThreadPoolExecutor

HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.normpath(os.path.join(HERE, "..", ".."))
RUN_TEST = os.path.join(REPO, "dv", "scripts", "run_test.py")
SUITE = os.path.join(REPO, "dv", "suite", "tests.txt")
MODEL = {"app": "obj_app/Vtb_elm_core", "mgmt": "obj_mgmt/Vtb_elm_core"}
MAX_CYCLES = "300000"
TIMEOUT_S = 1800
# One coverage point of a coverage.dat line: C '<key/value pairs>' <count>
POINT_RE = re.compile(r"^C '(.*)' (\d+)$")


class Run:
    """One test run: a name, its run_test.py arguments and its output folder."""

    def __init__(self, name, args, wdir):
        self.name = name
        self.args = args
        self.wdir = wdir
        self.ok = False
        self.line = ""


def plain_run(name, build, cfg):
    tag = "cov"
    wdir = os.path.join(build, "tests", f"{name}-{tag}")
    args = ["--cfg", cfg, "--build", build, "--tag", tag, "--max-cycles", MAX_CYCLES, name]
    return Run(name, args, wdir)


def suite_runs(regex, build, cfg):
    """run_test.py lines of the suite list whose name matches regex, for configuration cfg."""
    runs = []
    with open(SUITE, encoding="utf-8") as fh:
        for line in fh:
            line = line.strip()
            if not line or line.startswith("#") or "|" not in line:
                continue
            name, cmd = [part.strip() for part in line.split("|", 1)]
            if name.startswith("@") or not re.search(regex, name):
                continue
            words = shlex.split(cmd)
            if len(words) < 3 or words[1] != "dv/scripts/run_test.py":
                continue
            words = words[2:]
            if "--spike-only" in words:
                continue
            run_cfg = "app"
            out = []
            i = 0
            while i < len(words):
                w = words[i]
                if w in ("--build", "--tag", "--cfg"):
                    if w == "--cfg":
                        run_cfg = words[i + 1]
                    i += 2
                    continue
                if w.startswith(("--build=", "--tag=")):
                    i += 1
                    continue
                if w.startswith("--cfg="):
                    run_cfg = w.split("=", 1)[1]
                    i += 1
                    continue
                out.append(w)
                i += 1
            if run_cfg != cfg:
                continue
            tag = "cov_" + re.sub(r"[^\w.\-]", "_", name)
            test = out[-1]
            wdir = os.path.join(build, "tests", f"{test}-{tag}")
            runs.append(Run(name, ["--cfg", cfg, "--build", build, "--tag", tag] + out, wdir))
    return runs


def execute(run, python):
    """Run one test through run_test.py; record PASS/FAIL and its coverage file."""
    os.makedirs(run.wdir, exist_ok=True)
    dat = os.path.join(run.wdir, "coverage.dat")
    if os.path.exists(dat):
        os.remove(dat)
    cmd = [python, RUN_TEST] + run.args[:-1] + [
        f"--plusarg=+verilator+coverage+file+{dat}", run.args[-1]]
    log = os.path.join(run.wdir, "cov_run.log")
    try:
        proc = subprocess.run(cmd, cwd=REPO, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, timeout=TIMEOUT_S, check=False)
        out = proc.stdout
        rc = proc.returncode
    except subprocess.TimeoutExpired:
        out, rc = "", -1
    with open(log, "w", encoding="utf-8") as fh:
        fh.write("$ " + " ".join(cmd) + "\n" + out)
    results = [ln for ln in out.splitlines() if ln.startswith(("PASS ", "FAIL "))]
    warnings = [ln for ln in out.splitlines() if ln.startswith("WARNING elm_cov")]
    dut_log = os.path.join(run.wdir, f"dut_{run.args[1]}.log")
    if os.path.exists(dut_log):
        with open(dut_log, encoding="utf-8", errors="replace") as fh:
            warnings += [ln.rstrip() for ln in fh if ln.startswith("WARNING elm_cov")]
    if rc == -1:
        run.line = f"FAIL {run.name}: time-out after {TIMEOUT_S} s (see {log})"
    elif rc != 0 or not results or not results[-1].startswith("PASS "):
        why = results[-1] if results else f"no PASS/FAIL line, exit status {rc}"
        run.line = f"FAIL {run.name}: {why} (see {log})"
    elif not os.path.isfile(dat):
        run.line = f"FAIL {run.name}: the run wrote no coverage file {dat}"
    else:
        run.ok = True
        run.line = f"PASS {run.name}"
    run.warnings = warnings
    return run


def parse_points(path):
    """Coverage points of a .dat file: list of (hierarchy, count)."""
    points = []
    with open(path, encoding="utf-8", errors="replace") as fh:
        for line in fh:
            m = POINT_RE.match(line.rstrip("\n"))
            if not m:
                continue
            fields = {}
            for part in m.group(1).split("\x01"):
                if "\x02" in part:
                    key, val = part.split("\x02", 1)
                    fields[key] = val
            if fields.get("t") != "covergroup" or "h" not in fields:
                continue
            points.append((fields["h"], int(m.group(2))))
    return points


def report(points):
    """Text of the report: per covergroup, per coverpoint or cross, then the unhit bins."""
    groups = OrderedDict()
    for hier, count in sorted(points):
        parts = hier.split(".", 2)
        if len(parts) != 3:
            continue
        group, item, binname = parts
        groups.setdefault(group, OrderedDict()).setdefault(item, []).append((binname, count))
    lines = []
    all_hit = 0
    all_total = 0
    for group, items in groups.items():
        hit = sum(1 for bins in items.values() for _, c in bins if c > 0)
        total = sum(len(bins) for bins in items.values())
        all_hit += hit
        all_total += total
        lines.append(f"{group}: {hit}/{total} bins hit ({100.0 * hit / total:.1f} %)")
        for item, bins in items.items():
            ihit = sum(1 for _, c in bins if c > 0)
            lines.append(f"  {item}: {ihit}/{len(bins)}")
        for item, bins in items.items():
            unhit = [b for b, c in bins if c == 0]
            if unhit:
                lines.append(f"  unhit {item}: " + " ".join(unhit))
    pct = 100.0 * all_hit / all_total if all_total else 0.0
    lines.append(f"total: {all_hit}/{all_total} bins hit ({pct:.1f} %)")
    return lines


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("tests", nargs="*", help="test names (dv/tests/cases or rand_<seed>)")
    ap.add_argument("--suite", default="", help="regular expression on dv/suite/tests.txt names")
    ap.add_argument("--cfg", choices=sorted(MODEL), default="app")
    ap.add_argument("--build", default=os.path.join(REPO, "build", "cov"),
                    help="build folder holding the coverage model (obj_app/ or obj_mgmt/)")
    ap.add_argument("--jobs", type=int, default=4)
    ap.add_argument("--python", default=sys.executable)
    args = ap.parse_args()

    build = os.path.abspath(args.build)
    model = os.path.join(build, MODEL[args.cfg])
    if not os.access(model, os.X_OK):
        print(f"FAIL cov_report: no coverage model {model} "
              f"(make -f dv/cov/cov.mk dv-build-cov-{args.cfg})")
        return 1
    tool = shutil.which("verilator_coverage")
    if tool is None:
        print("FAIL cov_report: verilator_coverage not found")
        return 1
    runs = [plain_run(t, build, args.cfg) for t in args.tests]
    if args.suite:
        runs += suite_runs(args.suite, build, args.cfg)
    if not runs:
        print("FAIL cov_report: no tests given")
        return 1

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        done = list(pool.map(lambda r: execute(r, args.python), runs))
    for run in done:
        print(run.line)
        for w in run.warnings:
            print(f"  {w}")
    passed = [r for r in done if r.ok]
    failed = len(done) - len(passed)
    print(f"cov_report: {len(passed)} passed, {failed} failed")
    if not passed:
        print("FAIL cov_report: no passing run, nothing to merge")
        return 1

    odir = os.path.join(build, f"cov_{args.cfg}")
    os.makedirs(odir, exist_ok=True)
    merged = os.path.join(odir, "merged.dat")
    cmd = [tool, "--write", merged] + [os.path.join(r.wdir, "coverage.dat") for r in passed]
    proc = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                          check=False)
    if proc.returncode != 0 or not os.path.isfile(merged):
        print(proc.stdout)
        print("FAIL cov_report: verilator_coverage --write failed")
        return 1
    points = parse_points(merged)
    if not points:
        print(f"FAIL cov_report: no covergroup points in {merged}")
        return 1
    lines = [f"Functional coverage, configuration {args.cfg}, {len(passed)} passing runs: "
             + " ".join(r.name for r in passed)] + report(points)
    with open(os.path.join(odir, "report.txt"), "w", encoding="utf-8") as fh:
        fh.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    print(f"merged coverage: {merged}")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
