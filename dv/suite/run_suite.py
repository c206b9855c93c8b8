#!/usr/bin/env python3
"""Run the self-checking test suite and print one line per test and a closing summary.

Tests are listed in dv/suite/tests.txt, one per line: `name | command` (run from the
repository root with BUILD, VERILATOR and PYTHON in the environment). Lines whose name starts
with `@` are build steps. A test starts as soon as the build steps it needs have finished:
its dependencies are derived from its command (`--tb lockstep --cfg X` needs
@build.lockstep_X, `--cfg X` needs @build.X, `--spike-only` needs none) or declared by a
comment line `#needs <step> <regex>` (the step is needed by every test whose name matches the
regular expression); a command that names the top-level model folder ($BUILD/top) without a
known configuration needs every build step. A test whose build step failed is not run and
fails. Build steps and tests share --jobs places (a build step takes --build-threads of them
and gets as many build threads through DV_VJOBS; at most --build-jobs build steps at once);
the longest work goes first (the durations of the last run in this build folder, else
dv/suite/durations.txt, else an estimate from the command), build steps ahead of their tests
by the length of the work that waits on them. With ccache installed, Verilator's run-time
library is compiled through it (OBJCACHE=dv/suite/objcache.sh, cache in <build>/ccache).

A test passes when its command exits 0 and prints a line starting with "PASS". A test that
fails and is named in the known-issues list doc/known_issues.rst (a line containing
`test:<name>`) is reported as a known failure and does not fail the suite; every other
failure, a crash or a time-out does, and so does a missing or unreadable list. Each result
line gives the test's wall time and is followed by its PERF and TARGET lines (a failed
test's only when it printed a TARGET line); the run ends with the slowest tests and the line
"N passed, N failed (...)". --save-durations writes this run's durations
to dv/suite/durations.txt (a generated table, used only to order the next runs).
"""
import argparse
import heapq
import os
import re
import shutil
import subprocess
import sys
import textwrap
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
SUITE = os.path.join(ROOT, "dv", "suite", "tests.txt")
DURATIONS = os.path.join(ROOT, "dv", "suite", "durations.txt")
KNOWN_ISSUES = os.path.join(ROOT, "doc", "known_issues.rst")
NEEDS_RE = re.compile(r"^#needs\s+(@\S+)\s+(\S+)\s*$")
CFG_RE = re.compile(r"--cfg[ =](\w+)")
CYCLES_RE = re.compile(r"--max-cycles[ =](\d+)")
SLOWEST = 15


def read_suite(path):
    """Entries (name, command) in file order, and the declared needs (step, regex)."""
    entries, needs = [], []
    with open(path, encoding="utf-8") as f:
        for line in f:
            line = line.strip()
            m = NEEDS_RE.match(line)
            if m:
                needs.append((m.group(1), re.compile(m.group(2))))
                continue
            if not line or line.startswith("#"):
                continue
            if "|" not in line:
                raise SystemExit(f"tests.txt: line without '|': {line}")
            name, cmd = [part.strip() for part in line.split("|", 1)]
            entries.append((name, cmd))
    return entries, needs


def read_known_failures(path):
    """The test names of the known-issue lines (`test:<name>`) of the known-issues list."""
    known = set()
    with open(path, encoding="utf-8") as f:
        for line in f:
            known.update(re.findall(r"`+test:([\w.\-]+)`+", line))
    return known


def derive_needs(name, cmd, steps, declared):
    """The build steps a test needs (a subset of steps)."""
    need = {step for step, regex in declared if step in steps and regex.search(name)}
    top = re.search(r"\$\{?BUILD\}?/top\b", cmd) is not None
    if "run_test.py" in cmd and "--spike-only" not in cmd:
        cfg = CFG_RE.search(cmd)
        if cfg:
            lockstep = re.search(r"--tb[ =]lockstep\b", cmd) is not None
            step = ("@build.lockstep_" if lockstep else "@build.") + cfg.group(1)
            if step in steps:
                need.add(step)
                return need
        return set(steps)  # a model of an unknown configuration: wait for every build
    if top and "--spike-only" not in cmd and not need:
        return set(steps)
    return need


def estimate(name, cmd):
    """Seconds a test or build step takes, guessed from its command (no recorded duration)."""
    if name.startswith("@"):
        return 600.0 if "lockstep" in name else 300.0
    if "--spike-only" in cmd:
        return 5.0
    if "run_test.py" in cmd:
        cycles = CYCLES_RE.search(cmd)
        secs = 30.0 * (int(cycles.group(1)) / 300000 if cycles else 1.0)
        return secs * (2.0 if "lockstep" in cmd else 1.0)
    return 90.0  # a unit test that builds its own testbench


def read_durations(paths):
    """name -> (wall s, CPU s) of earlier runs; the first file that names a test wins."""
    durations = {}
    for path in paths:
        if not os.path.exists(path):
            continue
        with open(path, encoding="utf-8") as f:
            for line in f:
                parts = line.split()
                if len(parts) != 3 or line.startswith("#"):
                    continue
                try:
                    durations.setdefault(parts[0], (float(parts[1]), float(parts[2])))
                except ValueError:
                    pass
    return durations


def write_durations(path, durations, header):
    with open(path, "w", encoding="utf-8") as f:
        f.write(header)
        for name, (wall, cpu) in sorted(durations.items()):
            f.write(f"{name} {wall:.0f} {cpu:.0f}\n")


def run_one(name, cmd, env, logdir, timeout, need_pass=True):
    """Run one command in its own process group; returns ok, reason, wall s, CPU s (user and
    system time of the command and everything it waited for) and its PERF lines."""
    log = os.path.join(logdir, name.lstrip("@") + ".log")
    start = time.time()
    proc = subprocess.Popen(cmd, shell=True, cwd=ROOT, env=env, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, start_new_session=True)
    chunks = []
    reader = threading.Thread(target=lambda: chunks.append(proc.stdout.read()), daemon=True)
    reader.start()
    timed_out = threading.Event()

    def kill():
        timed_out.set()
        try:
            os.killpg(proc.pid, 9)
        except OSError:
            pass

    timer = threading.Timer(timeout, kill)
    timer.start()
    _, status, usage = os.wait4(proc.pid, 0)
    timer.cancel()
    proc.returncode = os.waitstatus_to_exitcode(status)
    reader.join()
    proc.stdout.close()
    out = b"".join(chunks).decode("utf-8", errors="replace")
    cpu = usage.ru_utime + usage.ru_stime
    if timed_out.is_set():
        ok, why = False, f"time-out after {timeout} s"
    else:
        ok = proc.returncode == 0 and (not need_pass or re.search(r"^PASS", out, re.M))
        why = "" if ok else f"exit {proc.returncode}"
    ok = bool(ok)
    with open(log, "w", encoding="utf-8") as f:
        f.write(out)
    if not ok:
        fails = [l for l in out.splitlines() if l.startswith("FAIL")]
        if fails:
            why = fails[-1]
    perf = [l for l in out.splitlines() if l.startswith(("PERF", "TARGET"))]
    return ok, why, time.time() - start, cpu, perf


class Scheduler:
    """Runs build steps and tests on a fixed number of places, longest critical path first."""

    def __init__(self, steps, tests, needs, cost, args, env, logdir, known):
        self.args, self.env, self.logdir, self.known = args, env, logdir, known
        self.cmd = dict(steps + tests)
        self.is_step = {name: True for name, _ in steps}
        self.needs = needs
        self.waiting = {name: set(needs[name]) for name, _ in tests}
        self.users = {name: [t for t, n in needs.items() if name in n] for name, _ in steps}
        self.failed_steps = set()
        # priority: a test its own duration; a step its duration plus the longest test
        # waiting on it plus the work of all its tests spread over the places
        places = max(1, args.jobs)
        self.prio = {name: cost[name] for name, _ in tests}
        for name, _ in steps:
            users = self.users[name]
            self.prio[name] = cost[name] + max([cost[t] for t in users] or [0.0]) + \
                sum(cost[t] for t in users) / places
        self.order = {name: i for i, (name, _) in enumerate(steps + tests)}
        self.ready = []
        for name, _ in steps:
            self.push(name)
        for name, _ in tests:
            if not self.waiting[name]:
                self.push(name)
        self.free = places
        self.builds = 0
        self.lock = threading.Condition()
        self.running = 0
        self.results = {}
        self.cpu = {}
        self.counts = {"passed": 0, "failed": 0, "known": 0}

    def push(self, name):
        heapq.heappush(self.ready, (-self.prio[name], self.order[name], name))

    def weight(self, name):
        return min(self.args.build_threads, self.args.jobs) if name in self.is_step else 1

    def pick(self):
        """The first ready item by priority that may start now (called with the lock held):
        a build step beyond --build-jobs is passed over; an item that needs more places than
        are free holds the places back for itself (nothing of lower priority starts)."""
        skipped, chosen = [], None
        while self.ready:
            item = heapq.heappop(self.ready)
            name = item[2]
            if name in self.is_step and self.builds >= self.args.build_jobs:
                skipped.append(item)
                continue
            if self.weight(name) > self.free and self.running > 0:
                skipped.append(item)
                break
            chosen = name
            break
        for item in skipped:
            heapq.heappush(self.ready, item)
        return chosen

    def run(self):
        threads = []
        with self.lock:
            while self.ready or self.running:
                name = self.pick()
                if name is None:
                    self.lock.wait()
                    continue
                self.free -= self.weight(name)
                self.running += 1
                if name in self.is_step:
                    self.builds += 1
                t = threading.Thread(target=self.work, args=(name,), daemon=True)
                threads.append(t)
                t.start()
        for t in threads:
            t.join()

    def work(self, name):
        env = self.env
        if name in self.is_step:
            env = dict(self.env, DV_VJOBS=str(self.weight(name)))
        step = name in self.is_step
        timeout = self.args.build_timeout if step else self.args.timeout
        try:
            ok, why, secs, cpu, perf = run_one(name, self.cmd[name], env, self.logdir,
                                               timeout, need_pass=not step)
        except Exception as exc:  # the runner itself failed: a failure of this item
            ok, why, secs, cpu, perf = False, f"runner error: {exc}", 0.0, 0.0, []
        with self.lock:
            self.free += self.weight(name)
            self.running -= 1
            self.results[name] = secs
            self.cpu[name] = cpu
            if name in self.is_step:
                self.builds -= 1
                self.report_step(name, ok, why, secs, cpu)
            else:
                self.report_test(name, ok, why, secs, perf, cpu)
            self.lock.notify_all()

    def report_step(self, name, ok, why, secs, cpu):
        print(f"{'BUILD' if ok else 'FAIL '} {name:32s} {secs:6.1f} s  (CPU {cpu:.0f} s)  {why}",
              flush=True)
        if not ok:
            self.counts["failed"] += 1
            self.failed_steps.add(name)
        for t in self.users[name]:
            self.waiting[t].discard(name)
            if self.waiting[t]:
                continue
            failed = sorted(self.needs[t] & self.failed_steps)
            if failed:
                self.report_test(t, False, "not run: build step failed: " + " ".join(failed),
                                 0.0, [])
            else:
                self.push(t)

    def report_test(self, name, ok, why, secs, perf, cpu=0.0):
        if ok:
            self.counts["passed"] += 1
            note = " (listed as a known issue: remove it from the list)" \
                if name in self.known else ""
            print(f"PASS  {name:32s} {secs:6.1f} s  (CPU {cpu:.0f} s){note}")
            for line in perf:
                print(f"      {line}")
        elif name in self.known:
            self.counts["failed"] += 1
            self.counts["known"] += 1
            print(f"KNOWN {name:32s} {secs:6.1f} s  {why}")
        else:
            self.counts["failed"] += 1
            print(f"FAIL  {name:32s} {secs:6.1f} s  {why}")
        if not ok and any(line.startswith("TARGET") for line in perf):
            for line in perf:
                print(f"      {line}")
        sys.stdout.flush()


def main():
    # the cores this process may use (what nproc prints)
    ncpu = len(os.sched_getaffinity(0)) if hasattr(os, "sched_getaffinity") else os.cpu_count()
    ncpu = max(1, ncpu or 1)
    ap = argparse.ArgumentParser(description=__doc__,
                                 formatter_class=argparse.RawDescriptionHelpFormatter)
    ap.add_argument("--build", default="build")
    ap.add_argument("--verilator", default="verilator")
    ap.add_argument("--python", default="python3")
    ap.add_argument("--jobs", type=int, default=ncpu,
                    help="places for tests and build threads (default: the machine's cores)")
    ap.add_argument("--timeout", type=int, default=900, help="wall seconds of a test")
    ap.add_argument("--build-timeout", type=int, default=3600,
                    help="wall seconds of a build step")
    ap.add_argument("--build-jobs", type=int, default=4, help="build steps at a time")
    ap.add_argument("--build-threads", type=int, default=2,
                    help="places (and build threads, DV_VJOBS) of one build step")
    ap.add_argument("--no-build", action="store_true",
                    help="skip the build steps (models already built in --build)")
    ap.add_argument("--select", default="", help="regular expression on test names")
    ap.add_argument("--no-ccache", action="store_true",
                    help="do not compile the models through ccache")
    ap.add_argument("--suite", default=SUITE, help="the test list (default dv/suite/tests.txt)")
    ap.add_argument("--save-durations", action="store_true",
                    help="write this run's durations to dv/suite/durations.txt")
    args = ap.parse_args()
    args.jobs = max(1, args.jobs)

    env = dict(os.environ, BUILD=os.path.abspath(args.build), VERILATOR=args.verilator,
               PYTHON=args.python)
    # Verilator's generated make files compile through $(OBJCACHE): objcache.sh passes the
    # compiles of Verilator's run-time library to ccache (cache in the build folder), so that
    # it is compiled once for all models and testbenches
    if "OBJCACHE" not in os.environ and not args.no_ccache:
        if shutil.which("ccache"):
            env["OBJCACHE"] = "sh " + os.path.join(ROOT, "dv", "suite", "objcache.sh")
            env.setdefault("CCACHE_DIR", os.path.join(os.path.abspath(args.build), "ccache"))
            # depend mode: a miss takes the compiler's -MMD output, no extra preprocessor run
            env.setdefault("CCACHE_DEPEND", "1")
        else:
            print("INFO suite: ccache not found, every build compiles Verilator's library")
    logdir = os.path.join(args.build, "suite")
    os.makedirs(logdir, exist_ok=True)
    entries, declared = read_suite(args.suite)
    all_steps = [e for e in entries if e[0].startswith("@")]
    tests = [e for e in entries
             if not e[0].startswith("@") and (not args.select or re.search(args.select, e[0]))]
    try:
        known = read_known_failures(KNOWN_ISSUES)
    except OSError as exc:
        print(f"FAIL suite: cannot read the known-issues list: {exc}")
        print("0 passed, 1 failed")
        return 1
    if not tests:
        print("FAIL suite: no tests selected")
        print("0 passed, 1 failed")
        return 1
    step_names = {name for name, _ in all_steps}
    needs = {name: set() if args.no_build else derive_needs(name, cmd, step_names, declared)
             for name, cmd in tests}
    wanted = set().union(*needs.values())
    steps = [e for e in all_steps if e[0] in wanted]

    last_run = os.path.join(logdir, "durations.txt")
    recorded = read_durations([last_run, DURATIONS])
    # a recorded run's CPU time (per place for a build step), as wall times depend on the load
    cost = {}
    for name, cmd in steps + tests:
        if name in recorded:
            threads = min(args.build_threads, args.jobs) if name.startswith("@") else 1
            cost[name] = max(1.0, recorded[name][1] / threads)
        else:
            cost[name] = estimate(name, cmd)

    start = time.time()
    sched = Scheduler(steps, tests, needs, cost, args, env, logdir, known)
    sched.run()
    wall = time.time() - start

    header = ("# Wall and CPU seconds of each test and build step in a run of "
              "dv/suite/run_suite.py (generated:\n# <build>/suite/durations.txt after every "
              "run, dv/suite/durations.txt with --save-durations);\n# used only to start the "
              "longest work first\n")
    this_run = {n: (sched.results[n], sched.cpu[n]) for n in sched.results}
    write_durations(last_run, dict(read_durations([last_run]), **this_run), header)
    if args.save_durations:
        write_durations(DURATIONS, dict(read_durations([DURATIONS]), **this_run), header)

    timed = sorted(((s, n) for n, s in sched.results.items() if not n.startswith("@")),
                   reverse=True)[:SLOWEST]
    if timed:
        text = ", ".join(f"{n} {s:.0f}/{sched.cpu[n]:.0f}" for s, n in timed)
        print(f"Slowest {len(timed)} tests (wall/CPU s):")
        for line in textwrap.wrap(text, 96, break_on_hyphens=False):
            print(f"  {line}")
    c = sched.counts
    unexpected = c["failed"] - c["known"]
    cpu_steps = sum(t for n, t in sched.cpu.items() if n.startswith("@"))
    cpu_tests = sum(t for n, t in sched.cpu.items() if not n.startswith("@"))
    print(f"Suite wall time {wall:.0f} s on {args.jobs} places; CPU time {cpu_steps:.0f} s "
          f"in build steps, {cpu_tests:.0f} s in tests")
    print(f"{c['passed']} passed, {c['failed']} failed ({c['known']} known issues, "
          f"{unexpected} unexpected)")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
