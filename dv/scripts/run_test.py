#!/usr/bin/env python3
"""Build and run one Elmwood top-level test.

Flow for test NAME:
  1. source: dv/tests/cases/NAME.S or NAME.c; a name rand_<seed> is generated
     by gen_random_test.py into the build folder first.
  2. ELF: riscv64-unknown-elf-gcc -march=rv64gc -mabi=lp64d -mcmodel=medany
     -nostdlib -static -T dv/sw/link.ld dv/sw/crt0.S <source>
  3. Spike: reference commit log (--log-commits, with -l for its trap lines, which
     the CSR comparison reads); Spike's exit status is the tohost code, 0 = pass.
  4. unless --spike-only: ELF -> memory image (objcopy -O verilog, then 128-bit
     rows), run the Verilator model of tb_elm_core, then compare_commits.py.
--no-spike skips steps 3 and the comparison (tests whose events Spike cannot
model: testbench interrupt lines, write-back bus errors); the program's own
pass code is still required. A source line "ELM_LDFLAGS: <flags>" adds link
flags (e.g. a section placed at a fixed address); "ELM_SPIKE_ISA: <isa>" replaces
Spike's --isa (default rv64imafdc_zicsr_zifencei_zicntr, the ISA built in this release).
With a +reset_at plusarg the simulation log must show that the reset under traffic
happened. Coherence directives (symbols of the ELF): "ELM_AGENT_REGION: <lo> <hi>" passes
the second agent's region to the model (+coh_agent_lo/+coh_agent_hi) and has the comparison
skip the register values of accesses to it; "ELM_COH_ACK: <sym>" passes +coh_ack_addr;
"ELM_COMPARE_SKIP_PC: <lo> <hi>" drops the entries with a pc in [lo, hi) from both logs. A
symbol that is missing fails the test.
--tag T writes the outputs to <build>/tests/<name>-T (runs of one program with
different plusargs or configurations in parallel).
--dbg-check (debug tests, with a +dbg_seq plusarg): the instructions the Debug Module feeds
(pc 0x800) are dropped from the DUT log before the comparison, the simulation log must
end its sequence ("DBG end"), and at every "DBG halt" record the dpc must be the pc of Spike's
entry number minstret and the registers read ("DBG reg", "DBG csr" for mscratch, sscratch,
mtvec and stvec when Spike logged a write of them) must equal the state Spike's log gives
after minstret instructions.
--target LABEL LINE CHECK (repeatable; a core run): after the comparison, exactly one line
of the simulation log must match the regular expression LINE, and CHECK, "EXPR OP LIMIT" (OP
one of >=, <=, >, <, ==), must hold. EXPR is arithmetic (+ - * / and floor()) on numbers and
on the line's fields: a word followed by a number names that number ("mcycle 6191" gives
mcycle = 6191); a word that names two numbers of the line is not usable. Printed as
"TARGET LABEL <value> OP LIMIT met" or "... MISSED" (a missed target fails the test); no
matching line, several, or an unusable field fail it too.
The last line printed is "PASS <name>" or "FAIL <name>: <reason>"; the exit
status is 0 only on PASS.
"""
import argparse
import ast
import math
import os
import re
import shlex
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.normpath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, HERE)

import compare_commits  # noqa: E402
import find_spike  # noqa: E402
import gen_random_test  # noqa: E402

CROSS = "riscv64-unknown-elf-"
ARCH_FLAGS = ["-march=rv64gc", "-mabi=lp64d", "-mcmodel=medany"]
SPIKE_MEM = "-m0x60000000:0x1000,0x80000000:0x10000000"
# The ISA the core executes in this release (RV64GC; the core's misa says so); Zicntr for the
# user counter CSRs.
SPIKE_ISA = "--isa=rv64imafdc_zicsr_zifencei_zicntr"
# PMP as built: 16 regions with a 4 KiB grain
SPIKE_PMP = ["--pmpregions=16", "--pmpgranularity=4096"]
SPIKE_TIMEOUT_S = 120
DUT_TIMEOUT_S = 3600
RANDOM_MAX_INSTR = 20000
LDFLAGS_RE = re.compile(r"ELM_LDFLAGS:(.*)$")
SPIKE_ISA_RE = re.compile(r"ELM_SPIKE_ISA:\s*(\S+)")
AGENT_RE = re.compile(r"ELM_AGENT_REGION:\s*(\S+)\s+(\S+)")
ACK_RE = re.compile(r"ELM_COH_ACK:\s*(\S+)")
SKIP_PC_RE = re.compile(r"ELM_COMPARE_SKIP_PC:\s*(\S+)\s+(\S+)")
DIRECTIVE_LINES = 60
RESET_INFO = "INFO reset under traffic"
MODEL = {"app": "obj_app/Vtb_elm_core", "mgmt": "obj_mgmt/Vtb_elm_core",
         "app_tage": "obj_app_tage/Vtb_elm_core",
         # test configuration: Management with Cfg.Tcontrol (make dv-build-mgmt_tc)
         "mgmt_tc": "obj_mgmt_tc/Vtb_elm_core"}
# --tb lockstep: the split-lock top (tb_elm_lockstep, make dv-build-lockstep-<cfg>)
LS_MODEL = {"app": "obj_ls_app/Vtb_elm_lockstep", "mgmt": "obj_ls_mgmt/Vtb_elm_lockstep"}
DBG_FEED = (0x800, 0x804)
DBG_HALT_RE = re.compile(r"^DBG halt \d+ dpc 0x([0-9a-f]+) minstret (\d+) cause (\d+)")
DBG_REG_RE = re.compile(r"^DBG reg ([xf])(\d+) 0x([0-9a-f]+)")
DBG_CSR_RE = re.compile(r"^DBG csr 0x([0-9a-f]+) 0x([0-9a-f]+)")
SPIKE_CSR_RE = re.compile(r"\bc(\d+)_\S+\s+0x([0-9a-fA-F]+)")
DBG_CSRS = {0x340, 0x140, 0x305, 0x105}


class TestError(Exception):
    """A failed step; the message is the FAIL reason."""


TARGET_OPS = {">=": lambda a, b: a >= b, "<=": lambda a, b: a <= b, "==": lambda a, b: a == b,
              ">": lambda a, b: a > b, "<": lambda a, b: a < b}
TARGET_CHECK_RE = re.compile(r"^(.+?)\s*(>=|<=|==|>|<)\s*(-?[0-9.]+)\s*$")
FIELD_RE = re.compile(r"([A-Za-z_]\w*)\s+(-?\d+(?:\.\d+)?)(?![\w.])")


def line_fields(line):
    """Field name -> number of a log line ("mcycle 6191 IPC 1.192"); a name given twice maps
    to None (not usable)."""
    fields = {}
    for m in FIELD_RE.finditer(line):
        name = m.group(1)
        fields[name] = None if name in fields else float(m.group(2))
    return fields


def eval_expr(expr, fields):
    """Value of the arithmetic expression expr over the fields; raises TestError."""
    try:
        tree = ast.parse(expr, mode="eval")
    except SyntaxError as exc:
        raise TestError(f"--target: cannot parse '{expr}'") from exc
    ops = {ast.Add: lambda a, b: a + b, ast.Sub: lambda a, b: a - b,
           ast.Mult: lambda a, b: a * b, ast.Div: lambda a, b: a / b}

    def value(node):
        if isinstance(node, ast.Expression):
            return value(node.body)
        if isinstance(node, ast.Constant) and isinstance(node.value, (int, float)):
            return float(node.value)
        if isinstance(node, ast.Name):
            if node.id not in fields:
                raise TestError(f"--target: no field '{node.id}' in the line")
            if fields[node.id] is None:
                raise TestError(f"--target: field '{node.id}' stands twice in the line")
            return fields[node.id]
        if isinstance(node, ast.BinOp) and type(node.op) in ops:
            try:
                return ops[type(node.op)](value(node.left), value(node.right))
            except ZeroDivisionError as exc:
                raise TestError(f"--target: division by zero in '{expr}'") from exc
        if isinstance(node, ast.UnaryOp) and isinstance(node.op, ast.USub):
            return -value(node.operand)
        if (isinstance(node, ast.Call) and isinstance(node.func, ast.Name)
                and node.func.id == "floor" and len(node.args) == 1 and not node.keywords):
            return float(math.floor(value(node.args[0])))
        raise TestError(f"--target: '{expr}' uses more than numbers, fields, + - * / and "
                        f"floor()")

    return value(tree)


def fmt_num(val):
    """A number as printed in a TARGET line: an integer as such, else three decimals."""
    if val == int(val):
        return str(int(val))
    return f"{val:.3f}".rstrip("0")


def check_targets(targets, lines):
    """Evaluate every --target on the simulation log lines; print a TARGET line each; raise
    TestError when one is missed or cannot be evaluated."""
    missed = []
    for label, line_re, check in targets:
        m = TARGET_CHECK_RE.match(check.strip())
        if not m:
            raise TestError(f"--target {label}: '{check}' is not 'EXPR OP LIMIT'")
        expr, op, limit = m.group(1), m.group(2), float(m.group(3))
        try:
            rex = re.compile(line_re)
        except re.error as exc:
            raise TestError(f"--target {label}: bad regular expression '{line_re}'") from exc
        hits = [ln for ln in lines if rex.search(ln)]
        if len(hits) != 1:
            raise TestError(f"--target {label}: {len(hits)} simulation log lines match "
                            f"'{line_re}' (one is needed)")
        if not hits[0].startswith("PERF "):
            print(hits[0])
        val = eval_expr(expr, line_fields(hits[0]))
        ok = TARGET_OPS[op](val, limit)
        print(f"TARGET {label} {fmt_num(val)} {op} {fmt_num(limit)} {'met' if ok else 'MISSED'}")
        if not ok:
            missed.append(label)
    if missed:
        raise TestError("target missed: " + " ".join(missed))


def run(cmd, log, timeout, cwd=None):
    """Run cmd, send stdout+stderr to log, return the exit status."""
    with open(log, "w", encoding="utf-8") as fh:
        fh.write("$ " + " ".join(cmd) + "\n")
        fh.flush()
        try:
            proc = subprocess.run(cmd, stdout=fh, stderr=subprocess.STDOUT,
                                  timeout=timeout, cwd=cwd, check=False)
        except subprocess.TimeoutExpired as exc:
            raise TestError(f"{os.path.basename(cmd[0])} timed out after {timeout} s "
                            f"(see {log})") from exc
        except OSError as exc:
            raise TestError(f"cannot run {cmd[0]}: {exc}") from exc
    return proc.returncode


def find_source(name, wdir):
    """Return the source path of test name, generating random tests."""
    if name.startswith("rand_"):
        out = os.path.join(wdir, name + ".S")
        gen_random_test.write_test(name, out)
        return out
    for ext in (".S", ".c"):
        src = os.path.join(REPO, "dv", "tests", "cases", name + ext)
        if os.path.isfile(src):
            return src
    raise TestError(f"no source dv/tests/cases/{name}.S or .c")


def source_lines(src):
    """The first DIRECTIVE_LINES lines of the source (where directives are read)."""
    with open(src, encoding="utf-8") as fh:
        return [line for _, line in zip(range(DIRECTIVE_LINES), fh)]


def source_ldflags(src):
    """Extra link flags from "ELM_LDFLAGS:" lines near the top of the source."""
    flags = []
    for line in source_lines(src):
        m = LDFLAGS_RE.search(line)
        if m:
            flags += shlex.split(m.group(1).replace("*/", ""))
    return flags


def source_spike_isa(src):
    """Spike's --isa: from an "ELM_SPIKE_ISA:" line near the top of the source, else the
    default."""
    for line in source_lines(src):
        m = SPIKE_ISA_RE.search(line)
        if m:
            return "--isa=" + m.group(1)
    return SPIKE_ISA


def elf_symbols(elf):
    """Symbol name -> address of the ELF (nm)."""
    proc = subprocess.run([CROSS + "nm", elf], capture_output=True, text=True, check=False)
    if proc.returncode != 0:
        raise TestError(f"nm failed on {elf}")
    syms = {}
    for line in proc.stdout.splitlines():
        parts = line.split()
        if len(parts) == 3:
            syms[parts[2]] = int(parts[0], 16)
    return syms


def source_coherence(src, elf):
    """(plusargs, skip pc ranges, agent ranges) from the coherence directives of the source."""
    lines = source_lines(src)
    found = [(AGENT_RE, "agent"), (ACK_RE, "ack"), (SKIP_PC_RE, "skip")]
    hits = [(kind, m) for line in lines for rex, kind in found for m in [rex.search(line)] if m]
    if not hits:
        return [], [], []
    syms = elf_symbols(elf)

    def addr(sym):
        if sym not in syms:
            raise TestError(f"coherence directive: no symbol {sym} in the ELF")
        return syms[sym]

    plusargs, skip, agent = [], [], []
    for kind, m in hits:
        if kind == "agent":
            lo, hi = addr(m.group(1)), addr(m.group(2))
            agent.append((lo, hi))
            plusargs += [f"+coh_agent_lo={lo:x}", f"+coh_agent_hi={hi:x}"]
        elif kind == "ack":
            plusargs.append(f"+coh_ack_addr={addr(m.group(1)):x}")
        else:
            skip.append((addr(m.group(1)), addr(m.group(2))))
    if len(agent) > 1:
        raise TestError("more than one ELM_AGENT_REGION directive")
    return plusargs, skip, agent


def build_elf(name, src, wdir):
    """Compile and link; return the ELF path."""
    elf = os.path.join(wdir, name + ".elf")
    sw = os.path.join(REPO, "dv", "sw")
    cmd = [CROSS + "gcc"] + ARCH_FLAGS + [
        "-nostdlib", "-static", "-ffreestanding", "-fno-builtin", "-O2", "-g",
        "-Wl,--no-warn-rwx-segments", "-I" + sw, "-T", os.path.join(sw, "link.ld")
    ] + source_ldflags(src) + [os.path.join(sw, "crt0.S"), src, "-o", elf]
    if run(cmd, os.path.join(wdir, "gcc.log"), 120) != 0:
        raise TestError(f"compile failed (see {os.path.join(wdir, 'gcc.log')})")
    with open(os.path.join(wdir, name + ".dis"), "w", encoding="utf-8") as fh:
        subprocess.run([CROSS + "objdump", "-d", "-M", "no-aliases", elf], stdout=fh,
                       check=False)
    return elf


def run_spike(name, elf, wdir, isa=SPIKE_ISA):
    """Run Spike; return the commit log path."""
    spike = find_spike.find_spike()
    if spike is None:
        raise TestError("Spike not found (dv/scripts/find_spike.py)")
    clog = os.path.join(wdir, "spike_commits.log")
    # -l adds the instruction trace and the trap lines ("exception ..., epc", "tval") that
    # the CSR comparison reads; the trace lines are skipped by the parser.
    cmd = [spike, isa, SPIKE_MEM] + SPIKE_PMP + ["-l", "--log-commits", "--log=" + clog, elf]
    rc = run(cmd, os.path.join(wdir, "spike.log"), SPIKE_TIMEOUT_S)
    if rc != 0:
        raise TestError(f"Spike reports tohost code {rc} (see {os.path.join(wdir, 'spike.log')})")
    entries = compare_commits.parse_log(clog, "spike")
    entries = compare_commits.trim_spike(entries, compare_commits.entry_point(elf))
    if not entries:
        raise TestError("Spike commit log is empty")
    if name.startswith("rand_") and len(entries) > RANDOM_MAX_INSTR:
        raise TestError(f"random test ran {len(entries)} instructions on Spike "
                        f"(limit {RANDOM_MAX_INSTR})")
    print(f"INFO {name}: Spike retired {len(entries)} instructions from the entry point")
    return clog


def elf_to_image(elf, wdir):
    """ELF -> image of 128-bit rows for elm_axi_mem_bfm: lines 'ROWADDR DATA' (hex)."""
    vhex = os.path.join(wdir, "image.vh")
    if run([CROSS + "objcopy", "-O", "verilog", elf, vhex],
           os.path.join(wdir, "objcopy.log"), 60) != 0:
        raise TestError("objcopy failed")
    rows = {}
    addr = 0
    with open(vhex, encoding="ascii") as fh:
        for line in fh:
            line = line.strip()
            if not line:
                continue
            if line.startswith("@"):
                addr = int(line[1:], 16)
                continue
            for byte in line.split():
                row = addr >> 4
                rows.setdefault(row, bytearray(16))[addr & 15] = int(byte, 16)
                addr += 1
    img = os.path.join(wdir, "image.hex")
    with open(img, "w", encoding="ascii") as fh:
        for row in sorted(rows):
            fh.write(f"{row:x} {bytes(reversed(rows[row])).hex()}\n")
    return img


def drop_fed(dut_log):
    """Copy of the DUT commit log without the instructions fed by the Debug Module."""
    out = dut_log.replace(".log", "_nofeed.log")
    dropped = 0
    with open(dut_log, encoding="utf-8") as src, open(out, "w", encoding="utf-8") as dst:
        for n, line in enumerate(src, 1):
            ent = compare_commits.parse_line(n, line.rstrip("\n"))
            if ent is not None and DBG_FEED[0] <= ent.pc < DBG_FEED[1]:
                dropped += 1
                continue
            dst.write(line)
    if dropped == 0:
        raise TestError("--dbg-check: no instruction fed by the Debug Module in the DUT log")
    print(f"INFO dbg-check: {dropped} fed instructions dropped from the DUT log")
    return out


def dbg_records(lines):
    """Halt records of the debug transport model: [(dpc, minstret, regs, csrs)]."""
    halts = []
    for ln in lines:
        m = DBG_HALT_RE.match(ln)
        if m:
            halts.append((int(m.group(1), 16), int(m.group(2)), {}, {}))
            continue
        m = DBG_REG_RE.match(ln)
        if m and halts:
            halts[-1][2][(m.group(1), int(m.group(2)))] = int(m.group(3), 16)
            continue
        m = DBG_CSR_RE.match(ln)
        if m and halts:
            halts[-1][3][int(m.group(1), 16)] = int(m.group(2), 16)
    return halts


def dbg_check(spike_log, elf, lines):
    """Compare the debug model's halt records with Spike's state; raise TestError."""
    if not any(ln.startswith("DBG end") for ln in lines):
        raise TestError("--dbg-check: the debug sequence did not end (no DBG end line)")
    ref = compare_commits.trim_spike(compare_commits.parse_log(spike_log, "spike"),
                                     compare_commits.entry_point(elf))
    halts = dbg_records(lines)
    if not halts:
        raise TestError("--dbg-check: no DBG halt record")
    state = {("x", r): 0 for r in range(32)}
    csrs = {}
    done = 0
    n_regs = 0
    for dpc, n, regs, rcsrs in sorted(halts, key=lambda h: h[1]):
        if n >= len(ref):
            raise TestError(f"--dbg-check: halt after {n} instructions, Spike retired {len(ref)}")
        for ent in ref[done:n]:
            for r, v in ent.xw:
                state[("x", r)] = v
            for r, v in ent.fw:
                state[("f", r)] = v
            for num, val in SPIKE_CSR_RE.findall(ent.text):
                csrs[int(num)] = int(val, 16)
        done = n
        if dpc != ref[n].pc:
            raise TestError(f"--dbg-check: dpc 0x{dpc:016x} after {n} instructions, Spike's "
                            f"next pc 0x{ref[n].pc:016x}")
        for key, val in regs.items():
            if key in state and state[key] != val:
                raise TestError(f"--dbg-check: {key[0]}{key[1]} = 0x{val:016x} after {n} "
                                f"instructions, Spike 0x{state[key]:016x}")
            n_regs += key in state
        for num, val in rcsrs.items():
            if num in DBG_CSRS and num in csrs:
                n_regs += 1
                if csrs[num] != val:
                    raise TestError(f"--dbg-check: CSR 0x{num:03x} = 0x{val:016x} after {n} "
                                    f"instructions, Spike 0x{csrs[num]:016x}")
    print(f"INFO dbg-check: {len(halts)} halts, dpc and {n_regs} register values match Spike")


def run_dut(name, elf, wdir, args):
    """Run the Verilator model; return the DUT commit log path and the simulation log lines."""
    model = os.path.join(args.build, MODEL[args.cfg])
    if args.tb == "lockstep":
        model = os.path.join(args.build, LS_MODEL[args.cfg])
    if not os.access(model, os.X_OK):
        raise TestError(f"no Verilator model {model} (make dv-build-{args.cfg} or "
                        f"dv-build-lockstep-{args.cfg})")
    img = elf_to_image(elf, wdir)
    clog = os.path.join(wdir, f"dut_commits_{args.cfg}.log")
    cmd = [model, f"+elf_image={img}", f"+commit_log={clog}", f"+test={name}",
           f"+max_cycles={args.max_cycles}", f"+seed={args.seed}",
           f"+verilator+seed+{args.seed}", "+verilator+rand+reset+2"] + args.plusarg
    cmd += getattr(args, "ls_plusargs", [])
    log = os.path.join(wdir, f"dut_{args.cfg}.log")
    rc = run(cmd, log, DUT_TIMEOUT_S)
    with open(log, encoding="utf-8", errors="replace") as fh:
        lines = [ln.rstrip("\n") for ln in fh]
    for ln in lines:
        if ln.startswith(("PERF ", "COVER ")):
            print(ln)
    last = [ln for ln in lines if ln.startswith(("PASS ", "FAIL "))]
    if rc != 0 or not last or not last[-1].startswith("PASS "):
        why = last[-1] if last else f"no PASS/FAIL line, exit status {rc}"
        raise TestError(f"simulation: {why} (see {log})")
    for pat in args.expect_log:
        if not any(re.search(pat, ln) for ln in lines):
            raise TestError(f"no simulation log line matches --expect-log '{pat}' (see {log})")
    if any(p.startswith("+reset_at=") for p in args.plusarg):
        if not any(ln.startswith(RESET_INFO) for ln in lines):
            raise TestError(f"+reset_at given but no reset under traffic happened: the "
                            f"program ended before that cycle (see {log})")
    return clog, lines


def run_lockstep(name, src, elf, wdir, args, skip_pcs, agent):
    """--tb lockstep: run the split-lock top; compare core A's log and core B's log with Spike
    (core B: the same program in lock mode, --prog-b in split mode). Returns the exit status."""
    clog_b = os.path.join(wdir, f"dut_commits_{args.cfg}_b.log")
    args.ls_plusargs = [f"+commit_log_b={clog_b}"]
    src_b, elf_b, skip_b, agent_b = src, elf, skip_pcs, agent
    if args.prog_b:
        wdir_b = os.path.join(wdir, "core_b")
        os.makedirs(wdir_b, exist_ok=True)
        src_b = find_source(args.prog_b, wdir_b)
        elf_b = build_elf(args.prog_b, src_b, wdir_b)
        _, skip_b, agent_b = source_coherence(src_b, elf_b)
        args.ls_plusargs += [f"+elf_image_b={elf_to_image(elf_b, wdir_b)}", "+ls_split"]
    if args.no_spike:
        print(f"INFO {name}: --no-spike: no Spike run, no commit comparison; "
              f"the programs' own pass codes decide")
        run_dut(name, elf, wdir, args)
    else:
        spike_log = run_spike(name, elf, wdir, source_spike_isa(src))
        spike_b = spike_log
        if args.prog_b:
            spike_b = run_spike(args.prog_b, elf_b, os.path.dirname(elf_b),
                                source_spike_isa(src_b))
        dut_log, sim_lines = run_dut(name, elf, wdir, args)
        if args.dbg_check:
            # the Debug Module on port set A; in lock mode the checker takes the same requests
            dut_log = drop_fed(dut_log)
            if not args.prog_b:
                clog_b = drop_fed(clog_b)
        # The lockstep bench's commit logger records register writes, not the CSR state lines
        # of the single-core commit monitor: the CSR and trap comparison runs on the
        # single-core bench only.
        for core, slog, dlog, e, sk, ag in (("A", spike_log, dut_log, elf, skip_pcs, agent),
                                            ("B", spike_b, clog_b, elf_b, skip_b, agent_b)):
            ok, msg = compare_commits.compare_files(slog, dlog, e, sk, ag, csrs=False)
            print(f"core {core}: {msg}")
            if not ok:
                raise TestError(f"commit log of core {core} differs from Spike")
        if args.dbg_check:
            dbg_check(spike_log, elf, sim_lines)
    print(f"PASS {name}")
    return 0


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("name", help="test name (dv/tests/cases/<name>.S|.c or rand_<seed>)")
    ap.add_argument("--spike-only", action="store_true", help="run the reference model only")
    ap.add_argument("--no-spike", action="store_true",
                    help="no Spike run and no comparison; the program's pass code decides")
    ap.add_argument("--tag", default="", help="suffix of the output folder tests/<name>-<tag>")
    ap.add_argument("--cfg", choices=sorted(MODEL), default="app")
    ap.add_argument("--build", default=os.path.join(REPO, "build", "dv"),
                    help="build folder (holds obj_app/, obj_mgmt/, tests/)")
    ap.add_argument("--seed", type=int, default=1, help="testbench seed")
    ap.add_argument("--max-cycles", type=int, default=2000000)
    ap.add_argument("--expect-log", action="append", default=[],
                    help="regular expression that some simulation log line must match, e.g. "
                         "a cover point's count: --expect-log 'COVER x: n [1-9]'")
    ap.add_argument("--tb", choices=["core", "lockstep"], default="core",
                    help="lockstep: the split-lock top; core B's commit log is compared with "
                         "Spike as well (lock mode: the same program, the checker's log)")
    ap.add_argument("--prog-b", default="",
                    help="with --tb lockstep: split mode, core B runs this program on its own "
                         "AXI model and Spike run")
    ap.add_argument("--dbg-check", action="store_true",
                    help="debug test: drop the fed instructions, compare the halt records")
    ap.add_argument("--plusarg", action="append", default=[],
                    help="extra plusarg for the simulation, e.g. --plusarg=+axi_bp_pct=30")
    ap.add_argument("--target", nargs=3, action="append", default=[],
                    metavar=("LABEL", "LINE", "CHECK"),
                    help="a requirement checked on the simulation log: the one line matching "
                         "the regular expression LINE must satisfy CHECK, e.g. --target ipc "
                         "'^PERF perf_sort_hash:' 'IPC >= 1.6'")
    args = ap.parse_args()
    name = args.name
    wdir = os.path.join(os.path.abspath(args.build), "tests",
                        name + ("-" + args.tag if args.tag else ""))
    os.makedirs(wdir, exist_ok=True)
    try:
        if args.spike_only and args.no_spike:
            raise TestError("--spike-only with --no-spike: nothing to run")
        if args.target and (args.spike_only or args.tb == "lockstep"):
            raise TestError("--target needs a core run (not --spike-only, not --tb lockstep)")
        src = find_source(name, wdir)
        elf = build_elf(name, src, wdir)
        coh_plusargs, skip_pcs, agent = source_coherence(src, elf)
        args.plusarg = coh_plusargs + args.plusarg
        if args.tb == "lockstep":
            return run_lockstep(name, src, elf, wdir, args, skip_pcs, agent)
        if args.no_spike:
            print(f"INFO {name}: --no-spike: no Spike run, no commit comparison; "
                  f"the program's own pass code decides")
            _, sim_lines = run_dut(name, elf, wdir, args)
            check_targets(args.target, sim_lines)
        else:
            spike_log = run_spike(name, elf, wdir, source_spike_isa(src))
            if not args.spike_only:
                dut_log, sim_lines = run_dut(name, elf, wdir, args)
                if args.dbg_check:
                    dut_log = drop_fed(dut_log)
                ok, msg = compare_commits.compare_files(spike_log, dut_log, elf, skip_pcs,
                                                        agent)
                print(msg)
                if not ok:
                    raise TestError("commit logs differ")
                if args.dbg_check:
                    dbg_check(spike_log, elf, sim_lines)
                check_targets(args.target, sim_lines)
    except TestError as exc:
        print(f"FAIL {name}: {exc}")
        return 1
    print(f"PASS {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
