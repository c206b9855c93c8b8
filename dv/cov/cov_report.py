#!/usr/bin/env python3
"""Run the suite on the coverage models, merge the coverage and write the coverage report.

Used by `make coverage` (see the test plan, section Coverage). The coverage models
(dv/cov/cov.mk: --coverage-line --coverage-user) sit where dv/scripts/run_test.py looks for a
model: <build>/obj_app and <build>/obj_mgmt. Runs, from dv/suite/tests.txt (names matching
--select, a regular expression, or listed in the file of --select @<file>, e.g. the coverage
selection dv/cov/selection.txt):
  top-level programs  every run_test.py line that runs a model (not --spike-only), with its own
                      plusargs and flags, --build <build>, --tag cov_<name> and
                      +verilator+coverage+file+<its folder>/coverage.dat
  unit testbenches    every `make ... run-tb_*` line, with BUILD=<build> (models in
                      <build>/unit) and VERILATOR given the coverage options; each binary
                      writes coverage.dat in its folder
Every selected run must pass and write its coverage file. verilator_coverage --write merges
the files into <build>/merged.dat. The report, <build>/report.txt, has these sections: runs,
exclusions (each with its reason, from dv/cov/exclusions.txt: RTL source lines and covergroup
bins that cannot occur; a removed bin that is hit fails the target), line and branch coverage per
RTL file, per unit (rtl/<unit>/) and in total, the test plan's cover points (every covergroup
bin of dv/cov and every cover property of the RTL, with its hit count), the largest uncovered
line ranges, and the result. Points of the same source file, line, column and kind merge
across instances, configurations and testbenches.
Lines: every source line spanned by a line or branch point of Verilator; hit when one of them
counts. Branches: each if/else outcome, each ?: outcome and each case item.
The exit status is 0 only when every run passed, every report section was written, line and
branch coverage are both at least --target percent and no cover point has zero hits.
"""
import argparse
import fnmatch
import os
import re
import shlex
import shutil
import subprocess
import sys
import time
from collections import OrderedDict, defaultdict
from concurrent.futures import ThreadPoolExecutor

HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.normpath(os.path.join(HERE, "..", ".."))
RUN_TEST = os.path.join(REPO, "dv", "scripts", "run_test.py")
SUITE = os.path.join(REPO, "dv", "suite", "tests.txt")
EXCLUSIONS = os.path.join(HERE, "exclusions.txt")
FILE_LISTS = [os.path.join(REPO, "rtl", f"elm_core_{c}.f") for c in ("app", "mgmt")]
MODEL = {"app": "obj_app/Vtb_elm_core", "mgmt": "obj_mgmt/Vtb_elm_core"}
COV_VFLAGS = "--coverage-line --coverage-user"
TIMEOUT_S = 1800
# One coverage point of a coverage.dat line: C '<key/value pairs>' <count>
POINT_RE = re.compile(r"^C '(.*)' (\d+)$")
# Kinds of Verilator's --coverage-line points that are branch outcomes
BRANCH_KINDS = ("if", "else", "elsif", "cond_then", "cond_else", "case")
SECTIONS = ("Runs", "Exclusions", "Line and branch coverage per RTL file",
            "Line and branch coverage per unit", "Total", "Test plan cover points",
            "Largest uncovered line ranges", "Result")
UNCOVERED_LIST = 40


class Run:
    """One suite line run for coverage: name, command, folder of its coverage file."""

    def __init__(self, name, kind, cmd, dat, env=None):
        self.name = name
        self.kind = kind  # "top" or "unit"
        self.cmd = cmd
        self.dat = dat
        self.env = env
        self.ok = False
        self.line = ""
        self.secs = 0.0
        self.cpu = 0.0
        self.warnings = []


def selection_regex(sel):
    """The --select argument as a regular expression on suite names: a regex as given, or
    "@<file>" (repository-relative): the suite names listed in that file, one a line (text
    after the name and lines starting with # are comments). Returns (regex, errors); a name
    that is not a suite line is an error."""
    if not sel.startswith("@"):
        return sel, []
    path = os.path.join(REPO, sel[1:])
    if not os.path.isfile(path):
        return None, [f"selection file {sel[1:]} not found"]
    names = []
    with open(path, encoding="utf-8") as fh:
        for line in fh:
            text = line.split("#", 1)[0].strip()
            if text:
                names.append(text.split()[0])
    suite = {name for name, _cmd in parse_suite(".")}
    errors = [f"selection file {sel[1:]}: {n} is not a suite line" for n in names
              if n not in suite]
    if not names:
        errors.append(f"selection file {sel[1:]} names no suite line")
    return "^(" + "|".join(re.escape(n) for n in names) + ")$", errors


def parse_suite(regex):
    """(name, command words) of the selected suite lines, build steps left out."""
    out = []
    with open(SUITE, encoding="utf-8") as fh:
        for line in fh:
            line = line.strip()
            if not line or line.startswith("#") or "|" not in line:
                continue
            name, cmd = [part.strip() for part in line.split("|", 1)]
            if name.startswith("@") or not re.search(regex, name):
                continue
            out.append((name, cmd))
    return out


def top_run(name, cmd, build, python):
    """A run_test.py line on the coverage model, or None for other lines."""
    words = shlex.split(cmd)
    if len(words) < 3 or words[1] != "dv/scripts/run_test.py" or "--spike-only" in words:
        return None
    words = words[2:]
    cfg = "app"
    out = []
    i = 0
    while i < len(words):
        w = words[i]
        if w in ("--build", "--tag", "--cfg"):
            if w == "--cfg":
                cfg = words[i + 1]
            i += 2
            continue
        if w.startswith(("--build=", "--tag=", "--cfg=")):
            if w.startswith("--cfg="):
                cfg = w.split("=", 1)[1]
            i += 1
            continue
        out.append(w)
        i += 1
    tag = "cov_" + re.sub(r"[^\w.\-]", "_", name)
    wdir = os.path.join(build, "tests", f"{out[-1]}-{tag}")
    dat = os.path.join(wdir, "coverage.dat")
    full = [python, RUN_TEST, "--cfg", cfg, "--build", build, "--tag", tag] + out[:-1] + [
        f"--plusarg=+verilator+coverage+file+{dat}", out[-1]]
    run = Run(name, "top", full, dat)
    run.cfg = cfg
    return run


def unit_run(name, cmd, build, verilator, python):
    """A `make run-tb_*` line with the coverage options, or None for other lines."""
    words = shlex.split(cmd)
    if not words or words[0] != "make":
        return None
    targets = [w for w in words[1:] if w.startswith("run-tb_")]
    if len(targets) != 1 or "-f" in words:
        return None
    tb = targets[0][len("run-"):]
    ubuild = os.path.join(build, "unit")
    full = ["make", "--no-print-directory", targets[0], f"BUILD={build}",
            f"VERILATOR={verilator} {COV_VFLAGS}", f"PYTHON={python}"]
    run = Run(name, "unit", full, None)
    run.tb = tb
    run.ubuild = ubuild
    return run


def find_unit_dat(run):
    """coverage.dat of a unit testbench run: the one in the folder of its binary."""
    hits = []
    for root, _dirs, files in os.walk(run.ubuild):
        if "coverage.dat" in files and os.path.basename(root) == run.tb:
            hits.append(os.path.join(root, "coverage.dat"))
    return hits[0] if len(hits) == 1 else None


def remove_unit_dat(run):
    for root, _dirs, files in os.walk(run.ubuild):
        if "coverage.dat" in files and os.path.basename(root) == run.tb:
            os.remove(os.path.join(root, "coverage.dat"))


def execute(run, logdir):
    """Run one suite line; PASS needs exit 0, a PASS line and a coverage file."""
    log = os.path.join(logdir, run.name + ".log")
    if run.kind == "top":
        os.makedirs(os.path.dirname(run.dat), exist_ok=True)
        if os.path.exists(run.dat):
            os.remove(run.dat)
    elif os.path.isdir(run.ubuild):
        remove_unit_dat(run)
    start = time.time()
    rc = -1
    # The run's output goes to its log; os.wait4 gives its CPU time (children included), the
    # figure that sizes the target for an idle machine whatever the load of this one.
    with open(log, "w", encoding="utf-8") as fh:
        fh.write("$ " + shlex.join(run.cmd) + "\n")
        fh.flush()
        proc = subprocess.Popen(run.cmd, cwd=REPO, stdout=fh, stderr=subprocess.STDOUT,
                                env=run.env)
        while True:
            pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                rc = os.waitstatus_to_exitcode(status)
                run.cpu = usage.ru_utime + usage.ru_stime
                proc.returncode = rc
                break
            if time.time() - start > TIMEOUT_S:
                proc.kill()
                proc.wait()
                rc = -1
                break
            time.sleep(0.5)
    run.secs = time.time() - start
    with open(log, encoding="utf-8", errors="replace") as fh:
        out = fh.read()
    results = [ln for ln in out.splitlines() if ln.startswith(("PASS", "FAIL"))]
    if run.kind == "unit":
        run.dat = find_unit_dat(run)
    else:
        dut_log = os.path.join(os.path.dirname(run.dat), f"dut_{run.cfg}.log")
        if os.path.exists(dut_log):
            with open(dut_log, encoding="utf-8", errors="replace") as fh:
                run.warnings = [ln.rstrip() for ln in fh if ln.startswith("WARNING elm_cov")]
    if rc == -1:
        run.line = f"FAIL {run.name}: time-out after {TIMEOUT_S} s (see {log})"
    elif rc != 0 or not results or not results[-1].startswith("PASS"):
        why = results[-1] if results else f"no PASS/FAIL line, exit status {rc}"
        run.line = f"FAIL {run.name}: {why} (see {log})"
    elif not run.dat or not os.path.isfile(run.dat):
        run.line = f"FAIL {run.name}: the run wrote no coverage file (see {log})"
    else:
        run.ok = True
        run.line = f"PASS {run.name} ({run.secs:.0f} s, CPU {run.cpu:.0f} s)"
    with open(os.path.join(logdir, run.name + ".result"), "w", encoding="utf-8") as fh:
        fh.write(f"{run.line}\n{run.secs:.1f} {run.cpu:.1f}\n")
    return run


def read_points(path):
    """Points of a coverage.dat file: list of (fields dict, count)."""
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
            points.append((fields, int(m.group(2))))
    return points


def rtl_path(name):
    """Repository-relative path of a point's source file, or None outside rtl/."""
    path = os.path.normpath(name if os.path.isabs(name) else os.path.join(REPO, name))
    rel = os.path.relpath(path, REPO)
    return rel if rel.startswith("rtl" + os.sep) else None


def span_lines(fields):
    """Source lines of a point: its S field (e.g. 4-5,11), else its own line."""
    lines = set()
    for part in fields.get("S", "").split(","):
        if not part:
            continue
        if "-" in part:
            lo, hi = part.split("-", 1)
            lines.update(range(int(lo), int(hi) + 1))
        else:
            lines.add(int(part))
    if not lines:
        lines.add(int(fields.get("l", "0")))
    return lines


def rtl_files():
    """The RTL files of the two configurations' file lists."""
    files = set()
    for flist in FILE_LISTS:
        with open(flist, encoding="utf-8") as fh:
            for line in fh:
                line = line.strip()
                if line.endswith(".sv") and not line.startswith(("#", "//", "+", "-")):
                    files.add(os.path.normpath(line))
    return sorted(files)


class Exclusions:
    """Rules of dv/cov/exclusions.txt; each keeps its reason and what it removed."""

    def __init__(self, path):
        self.rules = []
        self.errors = []
        self.sources = {}
        with open(path, encoding="utf-8") as fh:
            for num, line in enumerate(fh, 1):
                text = line.strip()
                if not text or text.startswith("#"):
                    continue
                parts = [p.strip() for p in re.split(r"\s\|\s", text)]
                kind = parts[0].split()[0] if parts[0] else ""
                rule = {"kind": kind, "num": num, "points": 0, "lines": set()}
                if kind == "region" and len(parts) == 3:
                    rule["glob"] = parts[0].split(None, 1)[1]
                    rule["start"] = re.compile(parts[1])
                elif kind == "block" and len(parts) == 4:
                    rule["glob"] = parts[0].split(None, 1)[1]
                    rule["start"] = re.compile(parts[1])
                    rule["end"] = re.compile(parts[2])
                elif kind == "line" and len(parts) == 3:
                    rule["glob"] = parts[0].split(None, 1)[1]
                    rule["match"] = re.compile(parts[1])
                elif kind == "file" and len(parts) == 2:
                    rule["glob"] = parts[0].split(None, 1)[1]
                elif kind == "bin" and len(parts) == 2:
                    # a covergroup bin that cannot occur: group.item.bin, a full match
                    rule["glob"] = parts[0].split(None, 1)[1]
                    rule["bin"] = re.compile(rule["glob"])
                    rule["bins"] = []
                else:
                    self.errors.append(f"exclusions.txt line {num}: cannot parse: {text}")
                    continue
                rule["reason"] = parts[-1]
                if len(rule["reason"]) < 10:
                    self.errors.append(f"exclusions.txt line {num}: no reason given")
                self.rules.append(rule)
        self.cache = {}

    def source(self, path):
        if path not in self.sources:
            with open(os.path.join(REPO, path), encoding="utf-8", errors="replace") as fh:
                self.sources[path] = fh.read().splitlines()
        return self.sources[path]

    def excluded_lines(self, rule, path):
        """Lines of path that rule removes (cached)."""
        key = (rule["num"], path)
        if key in self.cache:
            return self.cache[key]
        lines = set()
        if rule["kind"] != "bin" and fnmatch.fnmatch(path, rule["glob"]):
            src = self.source(path)
            if rule["kind"] == "file":
                lines = set(range(1, len(src) + 1))
            elif rule["kind"] == "line":
                lines = {i + 1 for i, t in enumerate(src) if rule["match"].search(t)}
            elif rule["kind"] == "block":
                start = None
                for i, t in enumerate(src):
                    if start is None and rule["start"].search(t):
                        start = i
                    elif start is not None and rule["end"].search(t):
                        lines.update(range(start + 1, i + 2))
                        start = None
            else:
                # A region opens at a preprocessor line that matches and closes at its own
                # `endif (nested `ifdef/`ifndef counted); an `else of it ends the region.
                i = 0
                while i < len(src):
                    if rule["start"].search(src[i]):
                        depth = 0
                        j = i
                        while j < len(src):
                            t = src[j].strip()
                            if re.match(r"`if(n)?def\b", t):
                                depth += 1
                            elif re.match(r"`endif\b", t) or (
                                    depth == 1 and re.match(r"`els(e|if)\b", t)):
                                if re.match(r"`endif\b", t):
                                    depth -= 1
                                if depth == 0 or re.match(r"`els(e|if)\b", t):
                                    break
                            j += 1
                        lines.update(range(i + 1, j + 2))
                        i = j
                    i += 1
        self.cache[key] = lines
        return lines

    def match(self, path, fields):
        """The first rule that removes this point, or None."""
        own = span_lines(fields) | {int(fields.get("l", "0"))}
        for rule in self.rules:
            if rule["kind"] != "bin" and own & self.excluded_lines(rule, path):
                return rule
        return None

    def match_bin(self, name):
        """The first bin rule that removes covergroup bin group.item.bin, or None."""
        for rule in self.rules:
            if rule["kind"] == "bin" and rule["bin"].fullmatch(name):
                return rule
        return None


def pragma_check():
    """Every `verilator coverage_off` in the RTL needs a reason on the comment line above."""
    errors = []
    found = []
    for path in rtl_files():
        with open(os.path.join(REPO, path), encoding="utf-8", errors="replace") as fh:
            src = fh.read().splitlines()
        for i, text in enumerate(src):
            if re.search(r"verilator\s+coverage_off", text):
                above = src[i - 1].strip() if i > 0 else ""
                if not re.match(r"//\s*\S.{9,}", above) or "verilator" in above:
                    errors.append(f"{path}:{i + 1}: coverage_off without a reason on the "
                                  f"comment line above")
                else:
                    found.append(f"{path}:{i + 1}: {above.lstrip('/ ').strip()}")
    return found, errors


def pct(hit, total):
    return 100.0 * hit / total if total else 100.0


def cover_label(excl, path, line):
    """Label of a cover property: `name :` on its line or the line above."""
    src = excl.source(path)
    for k in (line - 1, line - 2):
        if 0 <= k < len(src):
            m = re.match(r"\s*(\w+)\s*:(?!:)", src[k])
            if m:
                return m.group(1)
    return "(no label)"


def analyse(points, excl):
    """Line and branch figures per file, cover points, exclusion counts."""
    line_hits = defaultdict(lambda: defaultdict(int))  # file -> line -> count
    branches = defaultdict(lambda: defaultdict(int))   # file -> (l, n, o) -> count
    groups = OrderedDict()                             # covergroup -> item -> bin -> count
    covers = defaultdict(int)                          # (file, line) -> count
    other = 0
    for fields, count in points:
        kind = fields.get("t", "")
        if kind == "covergroup":
            parts = fields.get("h", "").split(".", 2)
            if len(parts) == 3:
                g, item, b = parts
                groups.setdefault(g, OrderedDict()).setdefault(item, OrderedDict())
                groups[g][item][b] = groups[g][item].get(b, 0) + count
            continue
        path = rtl_path(fields.get("f", ""))
        if path is None:
            continue
        if kind == "user":
            covers[(path, int(fields.get("l", "0")))] += count
            continue
        if kind not in ("line", "branch"):
            other += 1
            continue
        rule = excl.match(path, fields)
        if rule is not None:
            rule["points"] += 1
            rule["lines"].update((path, ln) for ln in span_lines(fields))
            continue
        for ln in span_lines(fields):
            line_hits[path][ln] += count
        o = fields.get("o", "")
        if kind == "branch" or o in BRANCH_KINDS:
            branches[path][(fields.get("l"), fields.get("n"), o)] += count
    return line_hits, branches, groups, covers, other


def uncovered_ranges(line_hits):
    """(length, file, first, last) of runs of unhit lines, largest first."""
    ranges = []
    for path, lines in line_hits.items():
        run = []
        for ln in sorted(lines):
            if lines[ln] == 0 and (not run or ln <= run[-1] + 2):
                run.append(ln)
                continue
            if run:
                ranges.append((len(run), path, run[0], run[-1]))
            run = [ln] if lines[ln] == 0 else []
        if run:
            ranges.append((len(run), path, run[0], run[-1]))
    ranges.sort(key=lambda r: (-r[0], r[1], r[2]))
    return ranges


def suite_lines_not_run(regex):
    """Names of suite lines that run a model or a unit testbench but are outside regex."""
    out = []
    for name, cmd in parse_suite("."):
        if re.search(regex, name):
            continue
        if top_run(name, cmd, "/", "python3") or unit_run(name, cmd, "/", "verilator",
                                                          "python3"):
            out.append(name)
    return out


def build_report(done, excl, pragmas, points, target, sel, regex, jobs, wall):
    """Report lines and the list of failure reasons."""
    fails = [r.line for r in done if not r.ok]
    lines = ["Coverage report (make coverage): Verilator --coverage-line and --coverage-user",
             f"Suite selection: {sel}" + (f" ({len(done)} lines)" if sel.startswith("@") else ""),
             ""]
    line_hits, branches, groups, covers, _other = analyse(points, excl)

    lines.append("== Runs")
    for kind, title in (("top", "top-level programs"), ("unit", "unit testbenches")):
        runs = [r for r in done if r.kind == kind]
        lines.append(f"{title}: {sum(r.ok for r in runs)} passed of {len(runs)}")
        for r in runs:
            lines.append(f"  {r.line}")
            lines += [f"    {w}" for w in r.warnings]
    skipped = suite_lines_not_run(regex)
    lines.append(f"suite lines not selected: {len(skipped)}" + (": " if skipped else ""))
    for k in range(0, len(skipped), 6):
        lines.append("  " + " ".join(skipped[k:k + 6]))
    cpu = sum(r.cpu for r in done)
    longest = max([r.secs for r in done] + [0.0])
    lines.append(f"CPU time of the runs: {cpu:.0f} s ({cpu / 60.0 / max(1, jobs):.1f} min on "
                 f"{jobs} idle cores); wall time of the runs {wall:.0f} s with {jobs} jobs; "
                 f"longest run {longest:.0f} s")
    lines.append("")

    lines.append("== Exclusions")
    # bin rules: the bins they remove (filled in below, listed after the figures)
    for rule in excl.rules:
        if rule["kind"] != "bin":
            lines.append(f"  {rule['kind']} {rule['glob']}: {len(rule['lines'])} lines, "
                         f"{rule['points']} points removed. Reason: {rule['reason']}")
    bin_rules_at = len(lines)
    for p in pragmas:
        lines.append(f"  coverage_off {p}")
    if not excl.rules and not pragmas:
        lines.append("  none")
    lines.append("")

    lines.append("== Line and branch coverage per RTL file")
    lines.append(f"  {'file':52s} {'lines':>15s} {'branches':>15s}")
    unit_l = defaultdict(lambda: [0, 0])
    unit_b = defaultdict(lambda: [0, 0])
    tot_l = [0, 0]
    tot_b = [0, 0]
    no_points = []
    for path in rtl_files():
        lh = line_hits.get(path, {})
        br = branches.get(path, {})
        if not lh:
            no_points.append(path)
            continue
        unit = path.split(os.sep)[1]
        lhit = sum(1 for c in lh.values() if c > 0)
        bhit = sum(1 for c in br.values() if c > 0)
        for acc, hit, tot in ((unit_l[unit], lhit, len(lh)), (unit_b[unit], bhit, len(br)),
                              (tot_l, lhit, len(lh)), (tot_b, bhit, len(br))):
            acc[0] += hit
            acc[1] += tot
        lines.append(f"  {path:52s} {lhit:5d}/{len(lh):5d} {pct(lhit, len(lh)):5.1f}% "
                     f"{bhit:5d}/{len(br):5d} {pct(bhit, len(br)):5.1f}%")
    for path in no_points:
        lines.append(f"  {path:52s} no line or branch points (package, or every line "
                     f"excluded)")
    lines.append("")

    lines.append("== Line and branch coverage per unit")
    for unit in sorted(unit_l):
        lh, lt = unit_l[unit]
        bh, bt = unit_b[unit]
        lines.append(f"  rtl/{unit + '/':47s} {lh:5d}/{lt:5d} {pct(lh, lt):5.1f}% "
                     f"{bh:5d}/{bt:5d} {pct(bh, bt):5.1f}%")
    lines.append("")

    lines.append("== Total")
    lpct = pct(*tot_l)
    bpct = pct(*tot_b)
    lines.append(f"  lines    {tot_l[0]}/{tot_l[1]} = {lpct:.1f} % (target {target:.0f} %)")
    lines.append(f"  branches {tot_b[0]}/{tot_b[1]} = {bpct:.1f} % (target {target:.0f} %)")
    if not tot_l[1] or not tot_b[1]:
        fails.append("no RTL line or branch points in the merged coverage")
    if lpct < target:
        fails.append(f"line coverage {lpct:.1f} % is below {target:.0f} %")
    if bpct < target:
        fails.append(f"branch coverage {bpct:.1f} % is below {target:.0f} %")
    lines.append("")

    lines.append("== Test plan cover points")
    zero = []
    if not groups:
        fails.append("no covergroup points in the merged coverage")
    for g, items in groups.items():
        nbins = 0
        nhit = 0
        nexcl = 0
        body = []
        for item, bins in items.items():
            for b, c in bins.items():
                name = f"{g}.{item}.{b}"
                rule = excl.match_bin(name)
                if rule is not None:
                    rule["bins"].append(name)
                    nexcl += 1
                    if c > 0:
                        # the rule says the bin cannot occur: a hit proves its argument wrong
                        body.append(f"    {name} {c}  EXCLUDED BUT HIT")
                        fails.append(f"excluded bin {name} was hit {c} times (exclusions.txt "
                                     f"line {rule['num']}: its argument is wrong)")
                    else:
                        body.append(f"    {name} {c}  excluded (exclusions.txt line "
                                    f"{rule['num']})")
                    continue
                nbins += 1
                nhit += c > 0
                body.append(f"    {name} {c}{'  ZERO' if c == 0 else ''}")
                if c == 0:
                    zero.append(name)
        lines.append(f"  covergroup {g}: {nhit}/{nbins} bins hit"
                     + (f" ({nexcl} bins excluded)" if nexcl else ""))
        lines += body
    for (path, ln), c in sorted(covers.items()):
        label = cover_label(excl, path, ln)
        lines.append(f"  cover property {label} ({path}:{ln}) {c}{'  ZERO' if c == 0 else ''}")
        if c == 0:
            zero.append(f"{label} ({path}:{ln})")
    if zero:
        fails.append(f"{len(zero)} test plan cover points with zero hits (marked ZERO in the "
                     f"section Test plan cover points)")
    lines.append("")

    bin_lines = []
    for rule in excl.rules:
        if rule["kind"] == "bin":
            bin_lines.append(f"  bin {rule['glob']}: {len(rule['bins'])} bins removed. "
                             f"Reason: {rule['reason']}")
            if not rule["bins"]:
                fails.append(f"exclusions.txt line {rule['num']}: bin rule matches no bin")
    lines[bin_rules_at:bin_rules_at] = bin_lines

    lines.append("== Largest uncovered line ranges")
    for length, path, lo, hi in uncovered_ranges(line_hits)[:UNCOVERED_LIST]:
        lines.append(f"  {length:4d} lines {path}:{lo}-{hi}")
    lines.append("")

    fails += excl.errors
    lines.append("== Result")
    for f in fails:
        lines.append(f"  FAIL {f}")
    lines.append("  PASS coverage" if not fails else f"  FAIL coverage: {len(fails)} reasons")
    missing = [s for s in SECTIONS if f"== {s}" not in lines]
    if missing:
        fails.append("report sections missing: " + ", ".join(missing))
    return lines, fails


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--build", default=os.path.join(REPO, "build", "coverage"))
    ap.add_argument("--select", default=".",
                    help="regular expression on suite test names, or @<file> naming them")
    ap.add_argument("--jobs", type=int, default=4)
    ap.add_argument("--python", default=sys.executable)
    ap.add_argument("--verilator", default="verilator")
    ap.add_argument("--target", type=float, default=90.0, help="percent of lines and branches")
    ap.add_argument("--report-only", action="store_true",
                    help="merge the coverage files of an earlier run and report, run nothing")
    args = ap.parse_args()

    build = os.path.abspath(args.build)
    regex, sel_errors = selection_regex(args.select)
    if sel_errors:
        for err in sel_errors:
            print(f"FAIL coverage: {err}")
        return 1
    tool = shutil.which("verilator_coverage")
    if tool is None:
        print("FAIL coverage: verilator_coverage not found")
        return 1
    runs = []
    for name, cmd in parse_suite(regex):
        run = top_run(name, cmd, build, args.python) or unit_run(
            name, cmd, build, args.verilator, args.python)
        if run is not None:
            runs.append(run)
    if not runs:
        print("FAIL coverage: no suite line selected")
        return 1
    for cfg in sorted({r.cfg for r in runs if r.kind == "top" and not args.report_only}):
        model = os.path.join(build, MODEL[cfg])
        if not os.access(model, os.X_OK):
            print(f"FAIL coverage: no coverage model {model} (dv/cov/cov.mk "
                  f"dv-build-cov-{cfg})")
            return 1
    logdir = os.path.join(build, "logs")
    os.makedirs(logdir, exist_ok=True)

    start = time.time()
    if args.report_only:
        done = []
        for r in runs:
            if r.kind == "unit":
                r.dat = find_unit_dat(r)
            r.ok = bool(r.dat) and os.path.isfile(r.dat)
            r.line = f"{'PASS' if r.ok else 'FAIL'} {r.name} (earlier run)"
            res = os.path.join(logdir, r.name + ".result")
            if r.ok and os.path.isfile(res):
                with open(res, encoding="utf-8") as fh:
                    text = fh.read().splitlines()
                if len(text) == 2 and text[0].startswith("PASS"):
                    r.line = text[0] + " (earlier run)"
                    r.secs, r.cpu = (float(x) for x in text[1].split())
                else:
                    r.ok = False
                    r.line = f"FAIL {r.name}: {text[0] if text else 'empty result'} (earlier run)"
            elif r.ok:
                # no result file (run stopped before it was written): its log decides
                log = os.path.join(logdir, r.name + ".log")
                last = ""
                if os.path.isfile(log):
                    with open(log, encoding="utf-8", errors="replace") as fh:
                        found = [ln.strip() for ln in fh if ln.startswith(("PASS", "FAIL"))]
                    last = found[-1] if found else ""
                r.ok = last.startswith("PASS")
                if not r.ok:
                    r.line = f"FAIL {r.name}: {last or 'no PASS line in its log'} (earlier run)"
            done.append(r)
    else:
        # Unit testbenches build their models first: start them early, longest last.
        order = [r for r in runs if r.kind == "unit"] + [r for r in runs if r.kind == "top"]
        with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            done = list(pool.map(lambda r: execute(r, logdir), order))
        for r in done:
            print(r.line)
    # an earlier run's wall time is not known: the sum of its runs' times over the jobs
    wall = sum(r.secs for r in done) / max(1, args.jobs) if args.report_only else (
        time.time() - start)
    passed = [r for r in done if r.ok]
    print(f"coverage runs: {len(passed)} passed, {len(done) - len(passed)} failed")
    if not passed:
        print("FAIL coverage: no passing run, nothing to merge")
        return 1

    merged = os.path.join(build, "merged.dat")
    cmd = [tool, "--write", merged] + [r.dat for r in passed]
    proc = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                          check=False)
    if proc.returncode != 0 or not os.path.isfile(merged):
        print(proc.stdout)
        print("FAIL coverage: verilator_coverage --write failed")
        return 1
    excl = Exclusions(EXCLUSIONS)
    pragmas, perrors = pragma_check()
    excl.errors += perrors
    lines, fails = build_report(done, excl, pragmas, read_points(merged), args.target,
                                args.select, regex, args.jobs, wall)
    report = os.path.join(build, "report.txt")
    with open(report, "w", encoding="utf-8") as fh:
        fh.write("\n".join(lines) + "\n")
    print("\n".join(lines[lines.index("== Total"):]))
    print(f"report: {report}")
    return 0 if not fails else 1


if __name__ == "__main__":
    sys.exit(main())
