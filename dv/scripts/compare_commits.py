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
    of integer and FP register writes (register and value).  CSR writes are
    ignored.  Memory addresses are compared only when both lines have them.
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

OPC_SYSTEM = 0x73
MASKED_CSRS = set(range(0xB00, 0xB20)) | set(range(0xC00, 0xC20)) | set(range(0xB80, 0xBA0)) \
    | set(range(0xC80, 0xCA0)) | {0x301, 0xF11, 0xF12, 0xF13, 0xF14, 0xF15}


class Entry:
    """One retired instruction."""

    __slots__ = ("lineno", "text", "priv", "pc", "instr", "xw", "fw", "mem", "store_addr")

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


def parse_line(lineno, text):
    """Return an Entry or None for a line that is not a commit record."""
    m = LINE_RE.match(text)
    if not m:
        return None
    ent = Entry(lineno, text, int(m.group(2)), int(m.group(3), 16), int(m.group(4), 16))
    rest = m.group(5)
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
        # c writes are ignored by the comparison
    return ent


def parse_log(path, who):
    """Parse a commit log into a list of Entry."""
    entries = []
    try:
        with open(path, encoding="utf-8", errors="replace") as fh:
            for n, line in enumerate(fh, 1):
                line = line.rstrip("\n")
                if who == "dut" and line.startswith("# reset"):
                    entries = []
                    continue
                ent = parse_line(n, line)
                if ent is not None:
                    entries.append(ent)
    except OSError as exc:
        raise SystemExit(f"compare_commits: cannot read {who} log {path}: {exc}") from exc
    return entries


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


MIP_CSR = 0x344
MIP_MTIP = 0x80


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


def compare(ref, dut, agent=()):
    """Compare entry lists; return (ok, message)."""
    if not ref:
        return False, "FAIL compare: the Spike log has no entries from the entry point"
    if not dut:
        return False, "FAIL compare: the DUT log has no entries"
    for i, (r, d) in enumerate(zip(ref, dut)):
        why = diff_entry(r, d, agent)
        if why is not None:
            msg = [f"FAIL compare: instruction {i} differs: {why}"]
            msg += context(ref, i, "spike") + context(dut, i, "dut  ")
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
    note = f" ({extra} DUT entries after the tohost store ignored)" if extra else ""
    if agent:
        n_agent = sum(1 for r in ref if any(in_ranges(a, agent) for a in r.mem))
        note += f" ({n_agent} accesses to agent lines: register values not compared)"
    return True, f"compare: {len(ref)} instructions match{note}"


def compare_files(spike_log, dut_log, elf, skip_pcs=(), agent=()):
    """Parse, trim and compare two log files. skip_pcs: [lo, hi) pc ranges dropped from both
    logs; agent: [lo, hi) address ranges whose loads' register values are not compared."""
    pc0 = entry_point(elf)
    ref = trim_spike(parse_log(spike_log, "spike"), pc0)
    dut = [e for e in parse_log(dut_log, "dut")]
    start = next((i for i, e in enumerate(dut) if e.pc == pc0), None)
    dut = dut[start:] if start is not None else dut
    if skip_pcs:
        n_ref, n_dut = len(ref), len(dut)
        ref = [e for e in ref if not in_ranges(e.pc, skip_pcs)]
        dut = [e for e in dut if not in_ranges(e.pc, skip_pcs)]
        if len(ref) == n_ref and len(dut) == n_dut:
            return False, "FAIL compare: no entry lies in the skipped pc ranges"
    ok, msg = compare(ref, dut, agent)
    if skip_pcs and ok:
        msg += (f" ({n_ref - len(ref)} Spike and {n_dut - len(dut)} DUT entries in the "
                f"skipped pc ranges)")
    return ok, msg


def main():
    ap = argparse.ArgumentParser(description="compare Spike and DUT commit logs")
    ap.add_argument("--elf", required=True, help="test ELF (for the entry point)")
    ap.add_argument("spike_log")
    ap.add_argument("dut_log")
    args = ap.parse_args()
    ok, msg = compare_files(args.spike_log, args.dut_log, args.elf)
    print(msg)
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
