#!/usr/bin/env python3
"""Compare a Spike --log-commits log with the testbench commit monitor's log.

Line format (both logs, one retired instruction per line):
  core   0: <priv> 0x<pc, 16 hex> (0x<instr, 8 hex or 4 hex for RVC>)[ <writes>]
where each write is "x<n> 0x<value>" (x-register, Spike pads n to two
columns), "f<n> 0x<value>" (FP register), "c<num>_<name> 0x<value>" (CSR),
"mem 0x<addr>" (load) or "mem 0x<addr> 0x<data>" (store).  Lines that do not
match (Spike's own messages) are skipped; a DUT line "# reset" discards the
DUT entries before it (reset-under-traffic re-runs the program).

Rules:
  * Spike's entries before the first one at the ELF entry point (boot ROM) are
    dropped; the Spike log ends with the store to tohost (Spike keeps running a
    few instructions while it polls the mailbox).
  * Compared per instruction: privilege, pc, instruction bits, and the lists
    of integer and FP register writes (register and value).  Memory addresses
    are compared only when both lines have them.
  * CSR writes (see CSR_DOC below): the DUT log carries the architectural CSR
    state of the commit unit: "# csr ; <every CSR>" after reset, " ; <changed
    CSRs>" at the end of the last line of each retirement group, and
    "# trap <priv> ; <cause, epc, tval of the entered mode and other changed
    CSRs>" for a trap entry.  At the end of each DUT retirement group, every CSR
    that Spike logged as written by an instruction of the group must hold
    Spike's last written value, and every CSR that changed in the DUT must have
    been written by Spike in the group (or through one of its views, e.g.
    sstatus for mstatus).  Spike's trap lines (its -l output: "exception <name>,
    epc" and "tval") are compared with the DUT's trap entries, in order: the
    cause, epc and tval registers of the entered mode must hold Spike's values,
    and a trap may change only those and mstatus.  The CSRs of EXCLUDED_CSRS are
    not compared (each with its reason); a CSR that Spike logs and that is
    neither compared nor excluded fails.
  * The written value of a CSR read of a counter (mcycle, minstret,
    mhpmcounter*, cycle, time, instret, hpmcounter*) or of an
    implementation-defined ID register (misa, mvendorid, marchid, mimpid,
    mhartid, mconfigptr) is not compared; the register number is.
  * A read of mip (0x344) is compared without bit 7 (MTIP): Spike's built-in
    CLINT holds the machine timer interrupt pending from reset (mtimecmp 0),
    while the testbench's timer line stays idle unless a test drives it.
  * Optional (from source directives, see run_test.py): entries whose pc lies in a skip range
    are dropped from both logs (a loop that polls a location written by the second agent
    runs a different number of times on each side); a load, LR, SC or AMO whose Spike entry
    has a memory address in an agent range has its register value not compared (the register
    number is): the second agent changes those locations, which Spike cannot model, and the
    memory checker of the testbench checks those values instead.
  * The first difference is reported with the 3 preceding entries of each
    log, and fails.  An empty log fails; a DUT log shorter than the Spike log
    fails; a DUT log longer than the Spike log passes only when the last Spike
    entry is the tohost store (the DUT retires the wait loop until the test
    bench stops it), otherwise lengths must match.
"""
import argparse
import re
import struct
import sys

TOHOST_ADDR = 0x60000000
CONTEXT = 3

LINE_RE = re.compile(r"^core\s+(\d+):\s+(\d)\s+0x([0-9a-fA-F]+)\s+\(0x([0-9a-fA-F]+)\)(.*)$")
TOKEN_RE = re.compile(r"\s*(x\d+|f\d+|c\d+_\S+|mem)\s+0x([0-9a-fA-F]+)(?:\s+0x([0-9a-fA-F]+))?")
CSR_TOKEN_RE = re.compile(r"\s*c(\d+)_(\S+)\s+0x([0-9a-fA-F]+)")
SPIKE_EXC_RE = re.compile(r"^core\s+\d+:\s+exception\s+(.+?),\s+epc\s+0x([0-9a-fA-F]+)\s*$")
SPIKE_TVAL_RE = re.compile(r"^core\s+\d+:\s+tval\s+0x([0-9a-fA-F]+)\s*$")
DUT_CSR_RE = re.compile(r"^# csr ;(.*)$")
DUT_TRAP_RE = re.compile(r"^# trap (\d) ;(.*)$")
MASK64 = 2**64 - 1
MIP_CSR = 0x344
MIP_MTIP = 0x80

# Spike's exception names (its -l trap lines) and the causes they stand for
SPIKE_CAUSES = {
    "trap_instruction_address_misaligned": 0, "trap_instruction_access_fault": 1,
    "trap_illegal_instruction": 2, "trap_breakpoint": 3, "trap_load_address_misaligned": 4,
    "trap_load_access_fault": 5, "trap_store_address_misaligned": 6,
    "trap_store_access_fault": 7, "trap_user_ecall": 8, "trap_supervisor_ecall": 9,
    "trap_machine_ecall": 11, "trap_instruction_page_fault": 12, "trap_load_page_fault": 13,
    "trap_store_page_fault": 15,
}
IRQ_NAME_RE = re.compile(r"^interrupt #(\d+)$")

# CSRs the DUT log reports (number -> name), from the commit unit's CSR registers
COMPARED_CSRS = {
    0x001: "fflags", 0x002: "frm", 0x003: "fcsr", 0x100: "sstatus", 0x104: "sie",
    0x105: "stvec", 0x106: "scounteren", 0x10A: "senvcfg", 0x140: "sscratch", 0x141: "sepc",
    0x142: "scause", 0x143: "stval", 0x144: "sip", 0x180: "satp", 0x300: "mstatus",
    0x302: "medeleg", 0x303: "mideleg", 0x304: "mie", 0x305: "mtvec", 0x306: "mcounteren",
    0x30A: "menvcfg", 0x340: "mscratch", 0x341: "mepc", 0x342: "mcause", 0x343: "mtval",
    0x344: "mip", 0x3A0: "pmpcfg0", 0x3A2: "pmpcfg2",
}
COMPARED_CSRS.update({0x3B0 + i: f"pmpaddr{i}" for i in range(16)})

# Not compared: (first, last) CSR number -> reason (the table of the testbench chapter)
EXCLUDED_CSRS = [
    ((0xB00, 0xB1F), "mcycle, minstret, mhpmcounter3-31: the core counts its own pipeline's "
                     "cycles and events, Spike its own; a written value is only the start"),
    ((0xC00, 0xC1F), "cycle, time, instret, hpmcounter3-31: read-only views of the counters "
                     "and of the platform time (never written)"),
    ((0x320, 0x320), "mcountinhibit: acts only on the counters, whose values are not "
                     "compared"),
    ((0x323, 0x33F), "mhpmevent3-31: the event numbers are implementation-defined (WARL): "
                     "the core's events are its own, Spike has others"),
    ((0x309, 0x309), "mvip: Spike logs this register of its own interrupt model with every "
                     "mip write; the core has no such CSR (the mip write is compared)"),
    ((0x7C0, 0x7CF), "custom safety CSRs: Spike does not implement them (the tests that use "
                     "them run without Spike)"),
    ((0x7A0, 0x7A8), "trigger CSRs (tselect, tdata1-3, tinfo, tcontrol, mcontext): the commit "
                     "monitor does not print the trigger module's state; the trigger tests "
                     "check it through the breakpoint traps, whose cause, epc and tval are "
                     "compared with Spike's"),
]
# Bits not compared in a written value: mip.MTIP (Spike's built-in timer holds the machine
# timer interrupt pending from reset, the testbench's timer line stays idle)
# pmpaddr bits G-1:0 (grain 4 KiB: G = 10): Spike logs the value as stored, while the read
# value (the DUT's view) shows these bits as the mode makes them read (zeros, or ones for
# NAPOT)
PMP_GRAIN_BITS = 0x3FF
# menvcfg.ADUE (bit 61): the core updates A and D bits in hardware without the bit (it reads
# zero); the virtual-memory tests run Spike with Svadu and set it, so that Spike does the same
MENVCFG_CSR = 0x30A
MENVCFG_ADUE = 1 << 61
VALUE_MASKS = {MIP_CSR: ~MIP_MTIP & MASK64, MENVCFG_CSR: ~MENVCFG_ADUE & MASK64}
VALUE_MASKS.update({0x3B0 + i: ~PMP_GRAIN_BITS & MASK64 for i in range(16)})
# A DUT change of the key is expected when Spike wrote one of these CSRs in the same group
CHANGE_COVER = {
    0x001: {0x001, 0x003}, 0x002: {0x002, 0x003}, 0x300: {0x300, 0x100},
    0x304: {0x304, 0x104},
}
CHANGE_COVER.update({0x3B0 + i: {0x3B0 + i, 0x3A0, 0x3A2} for i in range(16)})
# Views whose changes follow from other registers or from the interrupt lines: never
# reported as unexpected (fcsr, sstatus, sie, sip: views of fflags/frm, mstatus, mie;
# mip: pending bits follow the interrupt lines)
NO_CHANGE_CHECK = {0x003, 0x100, 0x104, 0x144, 0x344}
# CSRs a trap entry writes, per entered privilege (M: 3, S: 1)
TRAP_REGS = {3: (0x342, 0x341, 0x343), 1: (0x142, 0x141, 0x143)}
TRAP_MAY_CHANGE = {3: {0x342, 0x341, 0x343, 0x300}, 1: {0x142, 0x141, 0x143, 0x300}}


def excluded_reason(num):
    """The reason a CSR is not compared, or None."""
    for (lo, hi), why in EXCLUDED_CSRS:
        if lo <= num <= hi:
            return why
    return None


def parse_csr_tokens(text):
    """List of (number, value) from ' c<num>_<name> 0x<value>' tokens."""
    out = []
    pos = 0
    while pos < len(text):
        t = CSR_TOKEN_RE.match(text, pos)
        if not t:
            if text[pos:].strip():
                raise SystemExit(f"compare_commits: unparsed CSR field '{text[pos:].strip()}'")
            break
        pos = t.end()
        out.append((int(t.group(1)), int(t.group(3), 16)))
    return out

OPC_SYSTEM = 0x73
MASKED_CSRS = set(range(0xB00, 0xB20)) | set(range(0xC00, 0xC20)) | set(range(0xB80, 0xBA0)) \
    | set(range(0xC80, 0xCA0)) | {0x301, 0xF11, 0xF12, 0xF13, 0xF14, 0xF15}


class Entry:
    """One retired instruction."""

    __slots__ = ("lineno", "text", "priv", "pc", "instr", "xw", "fw", "mem", "store_addr",
                 "cw", "gend", "traps")

    def __init__(self, lineno, text, priv, pc, instr):
        self.lineno = lineno
        self.text = text
        self.priv = priv
        self.pc = pc
        self.instr = instr
        self.xw = []
        self.fw = []
        self.mem = []
        self.store_addr = None
        self.cw = []        # CSR writes (Spike) or changes (DUT): (number, value)
        self.gend = False   # DUT: last instruction of a retirement group
        self.traps = []     # trap entries just before this instruction


def parse_line(lineno, text):
    """Return an Entry or None for a line that is not a commit record."""
    m = LINE_RE.match(text)
    if not m:
        return None
    ent = Entry(lineno, text, int(m.group(2)), int(m.group(3), 16), int(m.group(4), 16))
    rest = m.group(5)
    if " ;" in rest:
        rest, csr_part = rest.split(" ;", 1)
        ent.gend = True
        ent.cw = parse_csr_tokens(csr_part)
    pos = 0
    while pos < len(rest):
        t = TOKEN_RE.match(rest, pos)
        if not t:
            break
        pos = t.end()
        kind, val, extra = t.group(1), int(t.group(2), 16), t.group(3)
        if kind.startswith("x"):
            reg = int(kind[1:])
            if reg != 0:
                ent.xw.append((reg, val))
        elif kind.startswith("f"):
            ent.fw.append((int(kind[1:]), val))
        elif kind == "mem":
            ent.mem.append(val)
            if extra is not None:
                ent.store_addr = val
        else:
            ent.cw.append((int(kind[1:].split("_", 1)[0]), val))
    return ent


class Log:
    """Entries of one log; for the DUT also the CSR state after reset and the changes of the
    entries before the first compared one."""

    def __init__(self):
        self.entries = []
        self.init = {}
        self.tail_traps = []


def spike_trap(name, epc):
    """(cause, epc, tval) of a Spike trap line; tval is set by a following tval line."""
    if name in SPIKE_CAUSES:
        return [SPIKE_CAUSES[name], epc, 0]
    m = IRQ_NAME_RE.match(name)
    if m:
        return [(1 << 63) | int(m.group(1)), epc, 0]
    raise SystemExit(f"compare_commits: unknown Spike exception name '{name}'")


def parse_log(path, who):
    """Parse a commit log into a list of Entry."""
    return parse_log_full(path, who).entries


def parse_log_full(path, who):
    """Parse a commit log into a Log (entries with their CSR fields and trap entries)."""
    log = Log()
    traps = []
    try:
        with open(path, encoding="utf-8", errors="replace") as fh:
            for n, line in enumerate(fh, 1):
                line = line.rstrip("\n")
                if who == "dut" and line.startswith("#"):
                    if line.startswith("# reset"):
                        log = Log()
                        traps = []
                        continue
                    m = DUT_CSR_RE.match(line)
                    if m:
                        log.init = dict(parse_csr_tokens(m.group(1)))
                        continue
                    m = DUT_TRAP_RE.match(line)
                    if m:
                        traps.append((int(m.group(1)), parse_csr_tokens(m.group(2)), n))
                        continue
                if who == "spike":
                    m = SPIKE_EXC_RE.match(line)
                    if m:
                        traps.append(spike_trap(m.group(1), int(m.group(2), 16)) + [n])
                        continue
                    m = SPIKE_TVAL_RE.match(line)
                    if m and traps:
                        traps[-1][2] = int(m.group(1), 16)
                        continue
                ent = parse_line(n, line)
                if ent is not None:
                    ent.traps = traps
                    traps = []
                    log.entries.append(ent)
    except OSError as exc:
        raise SystemExit(f"compare_commits: cannot read {who} log {path}: {exc}") from exc
    log.tail_traps = traps
    return log


def entry_point(elf):
    """Read e_entry of an ELF64 little-endian file."""
    with open(elf, "rb") as fh:
        hdr = fh.read(64)
    if hdr[:4] != b"\x7fELF" or hdr[4] != 2:
        raise SystemExit(f"compare_commits: {elf} is not an ELF64 file")
    return struct.unpack_from("<Q", hdr, 24)[0]


def trim_spike(entries, entry_pc):
    """Drop boot-ROM entries, end at the tohost store (inclusive)."""
    start = next((i for i, e in enumerate(entries) if e.pc == entry_pc), None)
    if start is None:
        return []
    out = entries[start:]
    for i, ent in enumerate(out):
        if ent.store_addr == TOHOST_ADDR:
            return out[:i + 1]
    return out


def masked_value(instr):
    """True when the rd value of this instruction is not compared."""
    if instr & 0x7F != OPC_SYSTEM or (instr >> 12) & 7 == 0:
        return False
    return (instr >> 20) in MASKED_CSRS




def csr_read_mask(instr):
    """Bits of a CSR read's rd value that are compared."""
    if instr & 0x7F == OPC_SYSTEM and (instr >> 12) & 7 != 0 and (instr >> 20) == MIP_CSR:
        return ~MIP_MTIP & (2**64 - 1)
    return 2**64 - 1


def in_ranges(addr, ranges):
    """True when addr lies in one of the [lo, hi) ranges."""
    return any(lo <= addr < hi for lo, hi in ranges)


def diff_entry(ref, dut, agent=()):
    """Return a description of the difference or None."""
    if ref.priv != dut.priv:
        return f"privilege {ref.priv} expected, {dut.priv} retired"
    if ref.pc != dut.pc:
        return f"pc 0x{ref.pc:016x} expected, 0x{dut.pc:016x} retired"
    if ref.instr != dut.instr:
        return f"instruction 0x{ref.instr:08x} expected, 0x{dut.instr:08x} retired"
    if masked_value(ref.instr) or any(in_ranges(a, agent) for a in ref.mem):
        rw = [r for r, _ in ref.xw]
        dw = [r for r, _ in dut.xw]
        if rw != dw:
            return f"register writes {rw} expected, {dw} retired (value not compared)"
    elif [(r, v & csr_read_mask(ref.instr)) for r, v in ref.xw] != \
            [(r, v & csr_read_mask(ref.instr)) for r, v in dut.xw]:
        fmt = lambda w: ", ".join(f"x{r}=0x{v:016x}" for r, v in w) or "none"  # noqa: E731
        return f"register writes [{fmt(ref.xw)}] expected, [{fmt(dut.xw)}] retired"
    if ref.fw != dut.fw:
        ffmt = lambda w: ", ".join(f"f{r}=0x{v:016x}" for r, v in w) or "none"  # noqa: E731
        return f"FP register writes [{ffmt(ref.fw)}] expected, [{ffmt(dut.fw)}] retired"
    if ref.mem and dut.mem and ref.mem != dut.mem:
        return (f"memory addresses {[hex(a) for a in ref.mem]} expected, "
                f"{[hex(a) for a in dut.mem]} retired")
    return None


def context(entries, idx, who):
    """Lines idx-CONTEXT..idx of a log for the report."""
    lines = []
    for ent in entries[max(0, idx - CONTEXT):idx + 1]:
        lines.append(f"  {who} line {ent.lineno}: {ent.text}")
    return lines


def csr_name(num):
    """Name of a CSR number for the report."""
    return f"{COMPARED_CSRS.get(num, 'csr')} (0x{num:03x})"


class CsrCheck:
    """DUT CSR state and the Spike CSR writes of the open DUT retirement group."""

    def __init__(self, init):
        self.dut = dict(init)
        self.pend = {}
        self.changed = {}

    def apply(self, changes):
        """Apply DUT CSR changes; return the numbers whose value changed."""
        moved = set()
        for num, val in changes:
            if self.dut.get(num) != val:
                moved.add(num)
            self.dut[num] = val
        return moved

    def trap(self, rtrap, dtrap):
        """Compare one trap entry; return a description of the difference or None."""
        cause, epc, tval, _ = rtrap
        priv, changes, _ = dtrap
        if self.pend:
            return "trap entry inside a DUT retirement group"
        if priv not in TRAP_REGS:
            return f"DUT trap entered privilege {priv}"
        moved = self.apply(changes)
        bad = sorted(n for n in moved
                     if n not in TRAP_MAY_CHANGE[priv] and n not in NO_CHANGE_CHECK)
        if bad:
            return "trap entry changed " + ", ".join(csr_name(n) for n in bad)
        for num, want in zip(TRAP_REGS[priv], (cause, epc, tval)):
            if num not in self.dut:
                return f"DUT log has no value of {csr_name(num)}"
            if self.dut[num] != want:
                return (f"trap entry: {csr_name(num)} 0x{want:016x} expected (Spike), "
                        f"0x{self.dut[num]:016x} in the DUT")
        return None

    def step(self, ref, dut):
        """Add one instruction's writes; compare at the end of a DUT group."""
        for num, val in ref.cw:
            self.pend[num] = val
        for num in self.apply(dut.cw):
            self.changed[num] = self.dut[num]
        return self.close() if dut.gend else None

    def close(self):
        """Compare the group's CSR writes and reset the group."""
        pend, changed = self.pend, self.changed
        self.pend, self.changed = {}, {}
        for num, val in pend.items():
            if excluded_reason(num) is not None:
                continue
            if num not in COMPARED_CSRS:
                return (f"Spike wrote CSR 0x{num:03x}, which the comparison neither compares "
                        f"nor excludes")
            if num not in self.dut:
                return f"DUT log has no value of {csr_name(num)}"
            mask = VALUE_MASKS.get(num, MASK64)
            if (self.dut[num] ^ val) & mask:
                return (f"CSR {csr_name(num)}: 0x{val:016x} written (Spike), "
                        f"0x{self.dut[num]:016x} in the DUT after the group")
        for num, val in sorted(changed.items()):
            if num in NO_CHANGE_CHECK or CHANGE_COVER.get(num, {num}) & pend.keys():
                continue
            return (f"CSR {csr_name(num)} changed to 0x{val:016x} in the DUT, Spike wrote no "
                    f"such CSR in the group")
        return None


def trap_text(trap, who):
    """A trap entry for the report."""
    if who == "spike":
        return f"  spike line {trap[3]}: trap cause 0x{trap[0]:x} epc 0x{trap[1]:x} " \
               f"tval 0x{trap[2]:x}"
    return f"  dut   line {trap[2]}: trap to privilege {trap[0]}, " + \
        " ".join(f"{csr_name(n)}=0x{v:x}" for n, v in trap[1])


def compare(ref, dut, agent=(), csr_init=None):
    """Compare entry lists; return (ok, message). csr_init: the DUT's CSR state before the
    first entry (None: CSRs and traps are not compared)."""
    if not ref:
        return False, "FAIL compare: the Spike log has no entries from the entry point"
    if not dut:
        return False, "FAIL compare: the DUT log has no entries"
    csr = CsrCheck(csr_init) if csr_init is not None else None
    n_traps = n_groups = 0
    for i, (r, d) in enumerate(zip(ref, dut)):
        why = None
        if csr is not None:
            if len(r.traps) != len(d.traps):
                why = (f"{len(r.traps)} trap entries expected before it (Spike), "
                       f"{len(d.traps)} taken")
            for rt, dt in zip(r.traps, d.traps):
                why = why or csr.trap(rt, dt)
                n_traps += 1
        why = why or diff_entry(r, d, agent)
        if why is None and csr is not None:
            n_groups += d.gend
            why = csr.step(r, d)
        if why is not None:
            msg = [f"FAIL compare: instruction {i} differs: {why}"]
            msg += [trap_text(t, "spike") for t in r.traps] + context(ref, i, "spike")
            msg += [trap_text(t, "dut") for t in d.traps] + context(dut, i, "dut  ")
            return False, "\n".join(msg)
    if len(dut) < len(ref):
        msg = [f"FAIL compare: DUT log ends after {len(dut)} instructions, Spike retired "
               f"{len(ref)}; next expected:"] + context(ref, len(dut), "spike")
        return False, "\n".join(msg)
    extra = len(dut) - len(ref)
    if extra and ref[-1].store_addr != TOHOST_ADDR:
        msg = [f"FAIL compare: DUT log has {extra} more instructions than Spike's; "
               f"first extra:"] + context(dut, len(ref), "dut  ")
        return False, "\n".join(msg)
    if csr is not None and (csr.pend or csr.changed):
        # the last Spike instruction's group ends on a later DUT line
        for d in dut[len(ref):]:
            for num in csr.apply(d.cw):
                csr.changed[num] = csr.dut[num]
            if d.gend:
                break
        why = csr.close()
        if why is not None:
            return False, f"FAIL compare: after the last instruction: {why}"
    note = f" ({extra} DUT entries after the tohost store ignored)" if extra else ""
    if csr is not None:
        note += f" (CSR state compared at {n_groups} group ends, {n_traps} trap entries)"
    if agent:
        n_agent = sum(1 for r in ref if any(in_ranges(a, agent) for a in r.mem))
        note += f" ({n_agent} accesses to agent lines: register values not compared)"
    return True, f"compare: {len(ref)} instructions match{note}"


def drop_ranges(entries, ranges):
    """Entries whose pc is outside the [lo, hi) ranges; the CSR writes and trap entries of a
    dropped entry go to the next kept one (its group end does not)."""
    out = []
    carry_cw, carry_traps = [], []
    for ent in entries:
        if in_ranges(ent.pc, ranges):
            carry_cw += ent.cw
            carry_traps += ent.traps
            continue
        ent.cw = carry_cw + ent.cw
        ent.traps = carry_traps + ent.traps
        carry_cw, carry_traps = [], []
        out.append(ent)
    return out


def compare_files(spike_log, dut_log, elf, skip_pcs=(), agent=(), csrs=True):
    """Parse, trim and compare two log files. skip_pcs: [lo, hi) pc ranges dropped from both
    logs; agent: [lo, hi) address ranges whose loads' register values are not compared;
    csrs: compare CSR writes and trap entries (the Spike log must have its -l trap lines)."""
    pc0 = entry_point(elf)
    ref = trim_spike(parse_log(spike_log, "spike"), pc0)
    dlog = parse_log_full(dut_log, "dut")
    dut = dlog.entries
    start = next((i for i, e in enumerate(dut) if e.pc == pc0), None)
    csr_init = None
    if csrs:
        if not dlog.init:
            return False, "FAIL compare: the DUT log has no CSR state line (# csr)"
        pre = CsrCheck(dlog.init)
        for ent in dut[:start or 0]:
            for trap in ent.traps:
                pre.apply(trap[1])
            pre.apply(ent.cw)
        csr_init = pre.dut
    dut = dut[start:] if start is not None else dut
    if skip_pcs:
        n_ref, n_dut = len(ref), len(dut)
        ref = drop_ranges(ref, skip_pcs)
        dut = drop_ranges(dut, skip_pcs)
        if len(ref) == n_ref and len(dut) == n_dut:
            return False, "FAIL compare: no entry lies in the skipped pc ranges"
    ok, msg = compare(ref, dut, agent, csr_init)
    if skip_pcs and ok:
        msg += (f" ({n_ref - len(ref)} Spike and {n_dut - len(dut)} DUT entries in the "
                f"skipped pc ranges)")
    return ok, msg


def main():
    ap = argparse.ArgumentParser(description="compare Spike and DUT commit logs")
    ap.add_argument("--elf", required=True, help="test ELF (for the entry point)")
    ap.add_argument("spike_log")
    ap.add_argument("dut_log")
    ap.add_argument("--no-csrs", action="store_true",
                    help="compare no CSR writes or trap entries (a Spike log without -l)")
    args = ap.parse_args()
    ok, msg = compare_files(args.spike_log, args.dut_log, args.elf, csrs=not args.no_csrs)
    print(msg)
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
