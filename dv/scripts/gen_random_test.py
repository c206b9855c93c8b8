#!/usr/bin/env python3
"""Constrained-random RV64GC test generator for the Elmwood top-level tests.

A test named rand_<seed> (seed: decimal integer) is a deterministic function of
the seed.  The program (assembly, linked with dv/sw/crt0.S) mixes:
  integer ALU register/immediate forms (incl. W forms, LUI, AUIPC), RVC forms,
  forward branches over short blocks, counted backward loops, JAL/JALR/C.JR,
  calls to leaf subroutines, loads and stores of every size in a 256-byte data
  window (aliasing, store-to-load forwarding pairs), M-extension multiply and
  divide with corner operands (zero divisor, most-negative / -1), CSR accesses
  to mscratch, and traps: illegal instruction (32-bit and 16-bit), ECALL,
  EBREAK, C.EBREAK.
Misaligned loads and stores are not generated: the core performs them in
hardware (the specification's choice) while the reference, Spike, traps on
them, so no commit log could match. The self-checking test isa_misaligned
covers them without Spike.
The trap handler (elm_trap_vector) skips the trapping instruction (2 or 4
bytes from the parcel at mepc) and counts traps; the test fails unless the
count equals the number of trapping instructions generated.  Traps are placed
in straight-line code only, so every one of them executes exactly once.

Register use: x2 = data window base, x3/x4 = trap handler scratch,
x30 = loop counter, x31 = trap counter; random operands use x1, x5..x29.

A test named rand_fp_<seed> adds F and D streams (the plain rand_<seed> programs
are unchanged): every F and D arithmetic, fused, sign-injection, min/max,
compare, classify, conversion and move instruction in both formats, on operands
loaded from a table of corner values (signed zeros, smallest and largest
subnormals and normals, infinities, quiet and signaling NaNs, values one ulp
around 1 and halfway cases of rounding, integer-conversion limits) or left by
earlier FP instructions, with static and dynamic rounding; frm written with
valid modes, fflags, frm and fcsr read back into integer registers; FLW, FLD,
FSW, FSD and their compressed forms in the data window; double values used as
single operands (not NaN-boxed, so read as the canonical NaN).

A test named rand_su_<seed> runs the same kinds of streams in segments of
S-mode and U-mode (satp Bare), with a seed-chosen medeleg (illegal
instruction, breakpoint, ECALL from U to S, or not), mcounteren/scounteren
and mode-specific traps: M-level CSRs and MRET from S; S-level CSRs, SRET,
SFENCE.VMA and WFI from U; counters without their counteren bit. CSR
accesses use sscratch in S-mode and permitted counters in U-mode (read into
x4, the handler scratch that no operand uses: their values are the core's). A segment
change is an ECALL with x30 = 0x5a0 + mode and x3 = the next segment's
address, serviced in M-mode (the S handler forwards it). A PMP entry opens
the whole address space to S and U.

A test named rand_vm_<seed> is a rand_su stream whose S and U segments run
under Sv39: identity mappings of the code and data pages built by M-mode
with seed-chosen superpage levels (1 GiB, 2 MiB or 4 KiB pages), user and
supervisor pages as the segment needs, and mstatus.SUM and MXR set at
random (the pages are readable and writable, so they change nothing yet).
The leaf PTEs have A and D either set or, at random, clear: then the
hardware updates them (Spike runs with Svadu and menvcfg.ADUE set, the
directive ELM_SPIKE_ISA at the top), so the stream takes no page fault;
with user pages nothing is delegated (S-mode cannot run the handler on a
user page).

A test named rand_vmp_<seed> (dv/scripts/gen_random_vmp.py) runs S-, U- and M-mode (MPRV)
segments over random Sv39 page tables with random permissions, SUM and MXR toggled,
demand-paged pages mapped by the trap handler; its description is in that file.

A test named rand_amo_<seed> adds, on the same mix, LR/SC pairs (word and doubleword, with
and without aq/rl, a few ALU instructions between them), lone SCs (which fail), every AMO
of both widths with every aq/rl combination, and FENCEs with assorted predecessor and
successor sets and FENCE.TSO, all naturally aligned in the data window. The instruction
stream of rand_<seed> does not depend on this: its random draws are unchanged.

A test named rand_trig_<seed> is the stream of rand_<seed> (the same draws) with Sdtrig
triggers 0 and 1 armed before it, action 0 (breakpoint exception), in M-mode with
mstatus.MIE set and no interrupt enabled: execute triggers on instructions of the top-level
straight-line code (a label is placed before some of them, from a second random generator),
load, store and load-or-store triggers on the data window; equal and NAPOT matches, or
trigger 0 GE chained with trigger 1 LT over a range (chain only from trigger 0: trigger 1 is
the last one of the Management configuration). The handler skips each triggered instruction
like the other traps; as the number of breakpoints depends on the loops and addresses, the
final check only asks for at least the generated traps, and the comparison with Spike on
every retired instruction decides (the handler's own load of the parcel at mepc cannot fire:
action-0 triggers do not match in M-mode with MIE clear).
"""
import argparse
import random
import sys

POOL = [1] + list(range(5, 30))
CREG = list(range(8, 16))
WINDOW = 256
CORNERS = [0, 1, -1, 2, -2, (1 << 63) - 1, -(1 << 63), (1 << 31) - 1, -(1 << 31),
           0xFFFFFFFF, 0x80000000, 0x7FF, -0x800, 0x5555555555555555, -0x5555555555555556]

ALU_RR = ["add", "sub", "sll", "slt", "sltu", "xor", "srl", "sra", "or", "and",
          "addw", "subw", "sllw", "srlw", "sraw"]
ALU_RI = ["addi", "slti", "sltiu", "xori", "ori", "andi", "addiw"]
SHIFT_I = [("slli", 63), ("srli", 63), ("srai", 63), ("slliw", 31), ("srliw", 31),
           ("sraiw", 31)]
MULDIV = ["mul", "mulh", "mulhsu", "mulhu", "mulw", "div", "divu", "rem", "remu",
          "divw", "divuw", "remw", "remuw"]
LOADS = [("lb", 1), ("lbu", 1), ("lh", 2), ("lhu", 2), ("lw", 4), ("lwu", 4), ("ld", 8)]
STORES = [("sb", 1), ("sh", 2), ("sw", 4), ("sd", 8)]
BRANCHES = ["beq", "bne", "blt", "bge", "bltu", "bgeu"]
AMOS = ["amoswap", "amoadd", "amoxor", "amoand", "amoor", "amomin", "amomax", "amominu",
        "amomaxu"]
ORDER = ["", ".aq", ".rl", ".aqrl"]
FENCES = ["fence", "fence rw, rw", "fence r, r", "fence w, w", "fence r, rw", "fence rw, w",
          "fence w, r", "fence iorw, iorw", "fence o, i", "fence.tso"]

# FP corner values as raw bit patterns (binary64, binary32)
FP_CORNERS_D = [0x0000000000000000, 0x8000000000000000, 0x0000000000000001, 0x800FFFFFFFFFFFFF,
                0x0010000000000000, 0x8010000000000000, 0x7FEFFFFFFFFFFFFF, 0xFFEFFFFFFFFFFFFF,
                0x7FF0000000000000, 0xFFF0000000000000, 0x7FF8000000000000, 0x7FF4000000000000,
                0xFFF8000000000001, 0x3FF0000000000000, 0xBFF0000000000000, 0x3FF0000000000001,
                0x3FEFFFFFFFFFFFFF, 0x3CA0000000000000, 0x3CA0000000000001, 0x4000000000000000,
                0x43E0000000000000, 0xC3E0000000000000, 0x43F0000000000000, 0x41DFFFFFFFC00000,
                0xC1E0000000000000, 0x41EFFFFFFFE00000, 0x3FF8000000000000, 0x400921FB54442D18,
                0x3FE0000000000000, 0x0008000000000000, 0x4330000000000000, 0xC330000000000001]
FP_CORNERS_S = [0x00000000, 0x80000000, 0x00000001, 0x807FFFFF, 0x00800000, 0x80800000,
                0x7F7FFFFF, 0xFF7FFFFF, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7FA00000,
                0xFFC00001, 0x3F800000, 0xBF800000, 0x3F800001, 0x3F7FFFFF, 0x33800000,
                0x33800001, 0x40000000, 0x5F000000, 0xDF000000, 0x5F800000, 0x4F000000,
                0xCF000000, 0x4F7FFFFF, 0x3FC00000, 0x40490FDB, 0x3F000000, 0x00400000,
                0x4B000000, 0xCB000001]
FP_RM = ["rne", "rtz", "rdn", "rup", "rmm", "dyn"]
FP_ARITH = ["fadd", "fsub", "fmul", "fdiv"]
FP_FUSED = ["fmadd", "fmsub", "fnmsub", "fnmadd"]
FP_NORM = ["fsgnj", "fsgnjn", "fsgnjx", "fmin", "fmax"]
FP_CMP = ["feq", "flt", "fle"]
FP_INT = ["w", "wu", "l", "lu"]


def s64(val):
    """Two's complement 64-bit value as a signed Python int."""
    val &= (1 << 64) - 1
    return val - (1 << 64) if val >> 63 else val


class Gen:
    """Instruction stream generator state."""

    def __init__(self, seed, fp=False, atomics=False, trig=False):
        self.fp = fp
        self.trig = trig
        self.trnd = random.Random(seed ^ 0x7A1)  # trigger draws (rand_trig_<seed>)
        self.trig_labels = []
        self.rnd = random.Random(seed)
        self.atomics = atomics
        self.lines = []
        self.subs = []
        self.label = 0
        self.traps = 0

    def new_label(self):
        self.label += 1
        return f".Lr{self.label}"

    def reg(self):
        return f"x{self.rnd.choice(POOL)}"

    def creg(self):
        return f"x{self.rnd.choice(CREG)}"

    def emit(self, text):
        self.lines.append("  " + text)

    def value(self):
        if self.rnd.random() < 0.5:
            return self.rnd.choice(CORNERS)
        return s64(self.rnd.getrandbits(64))

    # ---- non-trapping, non-control instructions -------------------------------
    def alu(self):
        kind = self.rnd.random()
        if kind < 0.40:
            self.emit(f"{self.rnd.choice(ALU_RR)} {self.reg()}, {self.reg()}, {self.reg()}")
        elif kind < 0.70:
            imm = self.rnd.randint(-2048, 2047)
            self.emit(f"{self.rnd.choice(ALU_RI)} {self.reg()}, {self.reg()}, {imm}")
        elif kind < 0.85:
            op, mx = self.rnd.choice(SHIFT_I)
            self.emit(f"{op} {self.reg()}, {self.reg()}, {self.rnd.randint(0, mx)}")
        elif kind < 0.93:
            self.emit(f"lui {self.reg()}, {self.rnd.randint(0, 0xFFFFF)}")
        else:
            self.emit(f"auipc {self.reg()}, {self.rnd.randint(0, 0xFFFFF)}")

    def rvc(self):
        r = self.rnd
        kind = r.randrange(16)
        nz6 = r.choice([i for i in range(-32, 32) if i != 0])
        if kind == 0:
            self.emit(f"c.addi {self.reg()}, {nz6}")
        elif kind == 1:
            self.emit(f"c.li {self.reg()}, {r.randint(-32, 31)}")
        elif kind == 2:
            nzimm = r.choice(list(range(1, 32)) + list(range(0xFFFE0, 0x100000)))
            self.emit(f"c.lui {self.reg()}, {nzimm}")
        elif kind == 3:
            self.emit(f"c.mv {self.reg()}, {self.reg()}")
        elif kind == 4:
            self.emit(f"c.add {self.reg()}, {self.reg()}")
        elif kind == 5:
            op = r.choice(["c.sub", "c.xor", "c.or", "c.and", "c.subw", "c.addw"])
            self.emit(f"{op} {self.creg()}, {self.creg()}")
        elif kind == 6:
            self.emit(f"c.andi {self.creg()}, {r.randint(-32, 31)}")
        elif kind == 7:
            self.emit(f"{r.choice(['c.srli', 'c.srai'])} {self.creg()}, {r.randint(1, 63)}")
        elif kind == 8:
            self.emit(f"c.slli {self.reg()}, {r.randint(1, 63)}")
        elif kind == 9:
            self.emit(f"c.addiw {self.reg()}, {r.randint(-32, 31)}")
        elif kind == 10:
            self.emit(f"c.ldsp {self.reg()}, {r.randrange(0, WINDOW, 8)}(sp)")
        elif kind == 11:
            self.emit(f"c.lwsp {self.reg()}, {r.randrange(0, WINDOW, 4)}(sp)")
        elif kind == 12:
            self.emit(f"c.sdsp {self.reg()}, {r.randrange(0, WINDOW, 8)}(sp)")
        elif kind == 13:
            self.emit(f"c.swsp {self.reg()}, {r.randrange(0, WINDOW, 4)}(sp)")
        elif kind == 14:
            self.emit(f"c.addi4spn {self.creg()}, sp, {r.randrange(4, 1024, 4)}")
        else:
            self.emit("c.nop")

    def mem(self):
        r = self.rnd
        if r.random() < 0.5:
            op, size = r.choice(LOADS)
        else:
            op, size = r.choice(STORES)
        off = r.randrange(0, WINDOW, size)
        self.emit(f"{op} {self.reg()}, {off}(sp)")
        if r.random() < 0.3:
            # dependent access to an overlapping address (forwarding / aliasing)
            lop, lsize = r.choice(LOADS)
            off2 = max(0, min(WINDOW - lsize, off - (off % lsize)))
            self.emit(f"{lop} {self.reg()}, {off2}(sp)")

    def muldiv(self):
        r = self.rnd
        op = r.choice(MULDIV)
        rs1, rs2 = self.reg(), self.reg()
        while rs2 == rs1:
            rs2 = self.reg()
        pick = r.random()
        if pick < 0.15:
            self.emit(f"li {rs2}, 0")
        elif pick < 0.30:
            wide = not op.endswith("w")
            self.emit(f"li {rs1}, {-(1 << 63) if wide else -(1 << 31)}")
            self.emit(f"li {rs2}, -1")
        elif pick < 0.40:
            self.emit(f"li {rs2}, {r.choice(CORNERS)}")
        self.emit(f"{op} {self.reg()}, {rs1}, {rs2}")

    def csr(self):
        r = self.rnd
        kind = r.randrange(5)
        if kind == 0:
            self.emit(f"csrrw {self.reg()}, mscratch, {self.reg()}")
        elif kind == 1:
            self.emit(f"csrrs {self.reg()}, mscratch, {self.reg()}")
        elif kind == 2:
            self.emit(f"csrrc {self.reg()}, mscratch, {self.reg()}")
        elif kind == 3:
            op = r.choice(["csrrwi", "csrrsi", "csrrci"])
            self.emit(f"{op} {self.reg()}, mscratch, {r.randint(0, 31)}")
        else:
            self.emit(f"csrr {self.reg()}, mscratch")

    # ---- F and D (rand_fp_<seed> only) ------------------------------------------
    def freg(self):
        return f"f{self.rnd.randrange(32)}"

    def rm(self):
        return self.rnd.choice(FP_RM)

    def fmt(self):
        return self.rnd.choice(["s", "d"])

    def fp_load_corner(self):
        """Load a corner value (or a double read as a single) into an FP register."""
        r = self.rnd
        tmp = self.reg()
        self.emit(f"la {tmp}, rand_fp_corners")
        if r.random() < 0.5:
            self.emit(f"fld {self.freg()}, {8 * r.randrange(len(FP_CORNERS_D))}({tmp})")
        else:
            self.emit(f"flw {self.freg()}, {256 + 4 * r.randrange(len(FP_CORNERS_S))}({tmp})")

    def fp_op(self):
        r = self.rnd
        f = self.fmt()
        kind = r.randrange(12)
        if kind == 0:
            op = r.choice(FP_ARITH)
            self.emit(f"{op}.{f} {self.freg()}, {self.freg()}, {self.freg()}, {self.rm()}")
        elif kind == 1:
            op = r.choice(FP_FUSED)
            self.emit(f"{op}.{f} {self.freg()}, {self.freg()}, {self.freg()}, {self.freg()}, "
                      f"{self.rm()}")
        elif kind == 2:
            self.emit(f"fsqrt.{f} {self.freg()}, {self.freg()}, {self.rm()}")
        elif kind == 3:
            self.emit(f"{r.choice(FP_NORM)}.{f} {self.freg()}, {self.freg()}, {self.freg()}")
        elif kind == 4:
            self.emit(f"{r.choice(FP_CMP)}.{f} {self.reg()}, {self.freg()}, {self.freg()}")
        elif kind == 5:
            self.emit(f"fclass.{f} {self.reg()}, {self.freg()}")
        elif kind == 6:
            self.emit(f"fcvt.{r.choice(FP_INT)}.{f} {self.reg()}, {self.freg()}, {self.rm()}")
        elif kind == 7:
            src = r.choice(FP_INT)
            if f == "d" and src in ("w", "wu"):
                # exact: no rounding-mode operand
                self.emit(f"fcvt.d.{src} {self.freg()}, {self.reg()}")
            else:
                self.emit(f"fcvt.{f}.{src} {self.freg()}, {self.reg()}, {self.rm()}")
        elif kind == 8:
            if f == "s":
                self.emit(f"fcvt.s.d {self.freg()}, {self.freg()}, {self.rm()}")
            else:
                self.emit(f"fcvt.d.s {self.freg()}, {self.freg()}")
        elif kind == 9:
            w = "w" if f == "s" else "d"
            if r.random() < 0.5:
                self.emit(f"fmv.x.{w} {self.reg()}, {self.freg()}")
            else:
                self.emit(f"fmv.{w}.x {self.freg()}, {self.reg()}")
        elif kind == 10:
            self.fp_load_corner()
        else:
            self.fp_csr()

    def fp_csr(self):
        r = self.rnd
        kind = r.randrange(6)
        if kind == 0:
            self.emit(f"csrr {self.reg()}, fflags")
        elif kind == 1:
            self.emit(f"csrr {self.reg()}, fcsr")
        elif kind == 2:
            self.emit(f"fsrmi {self.reg()}, {r.randint(0, 4)}")
        elif kind == 3:
            self.emit(f"csrrwi {self.reg()}, fflags, {r.randint(0, 31)}")
        elif kind == 4:
            self.emit(f"csrr {self.reg()}, frm")
        else:
            self.emit(f"csrrci {self.reg()}, fflags, {r.randint(0, 31)}")

    def fp_mem(self):
        r = self.rnd
        kind = r.randrange(6)
        if kind == 0:
            self.emit(f"fld {self.freg()}, {r.randrange(0, WINDOW, 8)}(sp)")
        elif kind == 1:
            self.emit(f"flw {self.freg()}, {r.randrange(0, WINDOW, 4)}(sp)")
        elif kind == 2:
            self.emit(f"fsd {self.freg()}, {r.randrange(0, WINDOW, 8)}(sp)")
        elif kind == 3:
            self.emit(f"fsw {self.freg()}, {r.randrange(0, WINDOW, 4)}(sp)")
        elif kind == 4:
            op = r.choice(["c.fldsp", "c.fsdsp"])
            self.emit(f"{op} {self.freg()}, {r.randrange(0, WINDOW, 8)}(sp)")
        else:
            # c.fld/c.fsd: compressed registers only (x8..x15, f8..f15)
            base = self.creg()
            self.emit(f"mv {base}, sp")
            op = r.choice(["c.fld", "c.fsd"])
            self.emit(f"{op} f{r.randrange(8, 16)}, {r.randrange(0, WINDOW, 8)}({base})")
        if r.random() < 0.3:
            # integer access to the same bytes (FP store to integer load, and the reverse)
            lop, lsize = r.choice(LOADS)
            self.emit(f"{lop} {self.reg()}, {r.randrange(0, WINDOW, lsize)}(sp)")

    def atomic(self):
        """An LR/SC pair, a lone SC, an AMO or a FENCE (rand_amo_<seed> only)."""
        r = self.rnd
        pick = r.random()
        if pick < 0.15:
            self.emit(r.choice(FENCES))
            return
        width, size = r.choice([("w", 4), ("d", 8)])
        addr = self.reg()
        self.emit(f"addi {addr}, sp, {r.randrange(0, WINDOW, size)}")
        if pick < 0.45:
            # Constrained LR/SC sequence: no memory access, trap or backward branch between.
            dst = self.reg()
            while dst == addr:
                dst = self.reg()
            self.emit(f"lr.{width}{r.choice(ORDER)} {dst}, ({addr})")
            for _ in range(r.randrange(0, 3)):
                src = self.reg()
                dst2 = self.reg()
                while dst2 == addr:
                    dst2 = self.reg()
                self.emit(f"add {dst2}, {dst}, {src}")
            dst = self.reg()
            self.emit(f"sc.{width}{r.choice(ORDER)} {dst}, {self.reg()}, ({addr})")
        elif pick < 0.5:
            # No reservation is held here (the last LR was followed by its SC): fails.
            self.emit(f"sc.{width}{r.choice(ORDER)} {self.reg()}, {self.reg()}, ({addr})")
        else:
            op = r.choice(AMOS)
            self.emit(f"{op}.{width}{r.choice(ORDER)} {self.reg()}, {self.reg()}, ({addr})")

    def simple(self):
        """One instruction without control flow and without traps."""
        if self.atomics and self.rnd.random() < 0.12:
            self.atomic()
            return
        if self.fp and self.rnd.random() < 0.45:
            if self.rnd.random() < 0.7:
                self.fp_op()
            else:
                self.fp_mem()
            return
        pick = self.rnd.random()
        if pick < 0.40:
            self.alu()
        elif pick < 0.60:
            self.rvc()
        elif pick < 0.80:
            self.mem()
        elif pick < 0.93:
            self.muldiv()
        else:
            self.csr()

    # ---- control flow and traps ----------------------------------------------
    def fwd_branch(self):
        lab = self.new_label()
        r = self.rnd
        if r.random() < 0.2:
            self.emit(f"{r.choice(['c.beqz', 'c.bnez'])} {self.creg()}, {lab}")
        else:
            self.emit(f"{r.choice(BRANCHES)} {self.reg()}, {self.reg()}, {lab}")
        for _ in range(r.randint(1, 5)):
            self.simple()
        self.lines.append(f"{lab}:")

    def loop(self):
        lab = self.new_label()
        self.emit(f"li x30, {self.rnd.randint(2, 5)}")
        self.lines.append(f"{lab}:")
        for _ in range(self.rnd.randint(3, 8)):
            self.simple()
        self.emit("addi x30, x30, -1")
        self.emit(f"bnez x30, {lab}")

    def jump(self):
        r = self.rnd
        lab = self.new_label()
        kind = r.randrange(4)
        if kind == 0:
            self.emit(f"jal x1, {lab}")
        elif kind == 1:
            tmp = self.reg()
            self.emit(f"la {tmp}, {lab}")
            self.emit(f"jalr {self.reg()}, 0({tmp})")
        elif kind == 2:
            tmp = self.reg()
            self.emit(f"la {tmp}, {lab}")
            self.emit(f"c.jr {tmp}")
        else:
            self.emit(f"c.j {lab}")
        for _ in range(r.randint(0, 3)):
            self.simple()
        self.lines.append(f"{lab}:")

    def call(self):
        lab = f".Lsub{len(self.subs)}"
        body = [f"{lab}:"]
        saved, self.lines = self.lines, []
        for _ in range(self.rnd.randint(1, 6)):
            self.alu()
        body += [ln for ln in self.lines if " x1," not in ln and not ln.strip().startswith("c.")]
        body.append("  ret")
        self.lines = saved
        self.subs.append(body)
        self.emit(f"jal x1, {lab}")

    def trap(self):
        r = self.rnd
        kind = r.randrange(5)
        if kind == 0:
            self.emit("csrrw x0, cycle, x0  # illegal: write to a read-only CSR")
        elif kind == 1:
            self.emit(".2byte 0x0000  # illegal 16-bit parcel")
        elif kind == 2:
            self.emit("ecall")
        elif kind == 3:
            self.emit(".4byte 0x00100073  # ebreak")
        else:
            self.emit("c.ebreak")
        self.traps += 1

    def body(self, count):
        choices = [(self.simple, 60), (self.fwd_branch, 10), (self.loop, 6), (self.jump, 6),
                   (self.call, 4), (self.trap, 6)]
        funcs = [f for f, _ in choices]
        weights = [w for _, w in choices]
        for _ in range(count):
            func = self.rnd.choices(funcs, weights)[0]
            if self.trig and func == self.simple and self.trnd.random() < 0.08:
                lab = f".Ltrg{len(self.trig_labels)}"
                self.trig_labels.append(lab)
                self.lines.append(f"{lab}:")
            func()

    # ---- triggers (rand_trig_<seed> only) ---------------------------------------
    def trig_setup(self):
        """Lines that arm triggers 0 and 1 (x3 and x4 as scratch, before the stream)."""
        r = self.trnd
        mc_m, mc_s, mc_u = 1 << 6, 1 << 4, 1 << 3
        kinds = {"exec": 1 << 2, "load": 1, "store": 2, "ldst": 3}
        lines = ["  li    x3, 8", "  csrs  mstatus, x3", "  csrw  mie, zero"]

        def arm(n, kind, match, tdata2_lines, chain=False):
            val = (6 << 60) | kinds[kind] | (match << 7) | (mc_s if r.random() < 0.5 else 0)
            val |= mc_u if r.random() < 0.5 else 0
            val |= mc_m if r.random() < 0.9 else 0
            val |= (1 << 11) if chain else 0
            lines.extend([f"  li    x3, {n}", "  csrw  tselect, x3"] + tdata2_lines +
                         ["  csrw  tdata2, x3", f"  li    x3, 0x{val:016x}", "  csrw  tdata1, x3"])

        def data_addr(align):
            off = r.randrange(0, WINDOW, align)
            return ["  la    x3, rand_data", f"  addi  x3, x3, {off}"]

        def exec_addr(idx):
            return [f"  la    x3, {self.trig_labels[idx]}"]

        chained = r.random() < 0.3
        if chained:
            kind = r.choice(["exec", "load", "store", "ldst"])
            if kind == "exec" and len(self.trig_labels) >= 2:
                i, j = sorted(r.sample(range(len(self.trig_labels)), 2))
                lo, hi = exec_addr(i), exec_addr(j)
            else:
                kind = "load" if kind == "exec" else kind
                a = r.randrange(0, WINDOW - 8, 8)
                b = r.randrange(a + 8, WINDOW + 1, 8)
                lo = ["  la    x3, rand_data", f"  addi  x3, x3, {a}"]
                hi = ["  la    x3, rand_data", f"  addi  x3, x3, {b}"]
            arm(0, kind, 2, lo, chain=True)
            arm(1, kind, 3, hi)
            return lines
        for n in range(2):
            kind = r.choice(["exec", "load", "store", "ldst"])
            if kind == "exec" and not self.trig_labels:
                kind = "load"
            if r.random() < 0.6:
                match = 0
                addr = (exec_addr(r.randrange(len(self.trig_labels))) if kind == "exec"
                        else data_addr(r.choice([1, 2, 4, 8])))
            else:
                match = 1
                size = r.choice([4, 8, 16, 32, 64])
                addr = (exec_addr(r.randrange(len(self.trig_labels))) if kind == "exec"
                        else data_addr(size))
                addr += [f"  andi  x3, x3, {-size}", f"  ori   x3, x3, {size // 2 - 1}"]
            arm(n, kind, match, addr)
        return lines


HEADER = """/* Generated by dv/scripts/gen_random_test.py for {name} (seed {seed}); do not edit. */
#include "elm_test.h"
  .option rvc
  .text
  .globl main
main:
  la    sp, rand_data
  li    x31, 0
  csrw  mscratch, zero
"""

HANDLER = """
/* Trap handler: skip the trapping instruction, count the trap. */
  .balign 4
  .globl elm_trap_vector
elm_trap_vector:
  csrr  x3, mepc
  lhu   x4, 0(x3)
  andi  x4, x4, 3
  addi  x3, x3, 2
  addi  x4, x4, -3
  bnez  x4, 1f
  addi  x3, x3, 2
1:
  csrw  mepc, x3
  csrr  x4, mcause
  addi  x31, x31, 1
  mret
"""


SVC_MAGIC = 0x5A0
MODE_U, MODE_S, MODE_M = 0, 1, 3


class PrivGen(Gen):
    """Streams in S-mode and U-mode segments (rand_su_<seed>, rand_vm_<seed>)."""

    def __init__(self, seed):
        super().__init__(seed)
        self.mode = MODE_M
        self.deleg = self.rnd.choice([0, 1 << 2, (1 << 2) | (1 << 3) | (1 << 8),
                                      (1 << 3) | (1 << 8)])
        self.mcounteren = self.rnd.choice([0, 1, 5, 7])
        self.scounteren = self.rnd.choice([0, 1, 5, 7]) & self.mcounteren
        self.segments = 0

    def counter_ok(self, bit):
        if self.mode == MODE_S:
            return bool(self.mcounteren >> bit & 1)
        return bool(self.mcounteren >> bit & 1) and bool(self.scounteren >> bit & 1)

    def csr(self):
        r = self.rnd
        if self.mode == MODE_S:
            kind = r.randrange(4)
            if kind == 0:
                self.emit(f"csrrw {self.reg()}, sscratch, {self.reg()}")
            elif kind == 1:
                self.emit(f"csrrs {self.reg()}, sscratch, {self.reg()}")
            elif kind == 2:
                self.emit(f"csrrci {self.reg()}, sscratch, {r.randint(0, 31)}")
            else:
                self.emit(f"csrr {self.reg()}, sscratch")
            return
        allowed = [name for bit, name in ((0, "cycle"), (1, "time"), (2, "instret"))
                   if self.counter_ok(bit)]
        if allowed:
            # counter values differ from Spike's: read into x4, which no operand uses
            self.emit(f"csrr x4, {r.choice(allowed)}")
        else:
            self.alu()

    def trap(self):
        r = self.rnd
        kinds = ["csrrw x0, cycle, x0  # illegal: write to a read-only CSR",
                 ".2byte 0x0000  # illegal 16-bit parcel", "ecall",
                 ".4byte 0x00100073  # ebreak", "c.ebreak", "csrr x4, mscratch"]
        if self.mode == MODE_S:
            kinds += ["mret", "csrr x4, mstatus", "csrr x4, mhartid"]
        else:
            kinds += ["sret", "mret", "csrr x4, sstatus", "csrr x4, sscratch", "wfi",
                      "sfence.vma"]
        for bit, name in ((0, "cycle"), (1, "time"), (2, "instret")):
            if not self.counter_ok(bit):
                kinds.append(f"csrr x4, {name}  # counteren clear")
        self.emit(r.choice(kinds))
        self.traps += 1

    def switch(self, mode):
        lab = f".Lseg{self.segments}"
        self.segments += 1
        self.emit(f"la x3, {lab}")
        self.emit(f"li x30, {SVC_MAGIC + mode}")
        self.emit("ecall")
        self.lines.append(f"{lab}:")
        self.mode = mode

    def program(self, segments, per_segment):
        for _ in range(segments):
            self.switch(self.rnd.choice([MODE_S, MODE_U]))
            self.body(per_segment)
        self.switch(MODE_M)


PRIV_SETUP = """  /* PMP entry 0 opens everything to S and U; delegation and counter enables */
  li    x3, -1
  csrw  pmpaddr0, x3
  li    x3, 0x1f
  csrw  pmpcfg0, x3
  li    x3, {deleg}
  csrw  medeleg, x3
  csrw  mideleg, zero
  csrw  mie, zero
  li    x3, {mcounteren}
  csrw  mcounteren, x3
  li    x3, {scounteren}
  csrw  scounteren, x3
  la    x3, s_trap_vector
  csrw  stvec, x3
  csrw  sscratch, zero
"""

PRIV_HANDLERS = """
/* M-mode handler: a segment change (x30 = 0x5a0 + mode) enters mode at x3; any other trap
 * is counted and skipped. */
  .balign 4
  .globl elm_trap_vector
elm_trap_vector:
  andi  x4, x30, -4
  addi  x4, x4, -0x5a0
  bnez  x4, 1f
  li    x4, 0x1800
  csrc  mstatus, x4
  andi  x4, x30, 3
  slli  x4, x4, 11
  csrs  mstatus, x4
  csrw  mepc, x3
  li    x30, 0
  mret
1:
  csrr  x3, mepc
  lhu   x4, 0(x3)
  andi  x4, x4, 3
  addi  x3, x3, 2
  addi  x4, x4, -3
  bnez  x4, 2f
  addi  x3, x3, 2
2:
  csrw  mepc, x3
  addi  x31, x31, 1
  mret

/* S-mode handler: a segment change is forwarded to M-mode (ECALL from S is never
 * delegated); any other trap is counted and skipped. */
  .balign 4
s_trap_vector:
  andi  x4, x30, -4
  addi  x4, x4, -0x5a0
  bnez  x4, 1f
  ecall
1:
  csrr  x3, sepc
  lhu   x4, 0(x3)
  andi  x4, x4, 3
  addi  x3, x3, 2
  addi  x4, x4, -3
  bnez  x4, 2f
  addi  x3, x3, 2
2:
  csrw  sepc, x3
  addi  x31, x31, 1
  sret
"""

# Sv39 identity map for rand_vm: root table, one level-1 and one level-0 table for the
# gigapage that holds the program; the leaf level of the code and data is seed-chosen.
VM_TABLES = """  .section .data.pt, "aw", @progbits
  .balign 4096
vm_root:
  .zero 4096
vm_l1:
  .zero 4096
vm_l0:
  .zero 4096
  .text
"""


def vm_setup(gen, supervisor_only=False):
    """M-mode code that builds the identity map of the program's gigapage and the device
    gigapage (tohost) and turns on Sv39 (ASID 1). With supervisor_only the identity pages
    are never U pages (the draw is made all the same)."""
    r = gen.rnd
    level = r.choice(["giga", "mega", "page"])
    perm_u = r.random() < 0.5 and not supervisor_only
    sum_mxr = r.randrange(4)
    gen.sum_mxr = sum_mxr
    ad_clear = r.random() < 0.5
    gen.ad_clear = ad_clear
    lines = ["  /* Sv39 identity map (leaf level: " + level +
             (", A and D clear" if ad_clear else "") + ") */"]
    # PTE flags: V R W X, A D unless cleared, U chosen below; G clear
    base_flags = 0x1 | 0x2 | 0x4 | 0x8 | (0 if ad_clear else 0x40 | 0x80) | \
        (0x10 if perm_u else 0)
    lines += [
        "  la    x5, vm_root",
        "  la    x6, vm_l1",
        "  la    x7, vm_l0",
        # device gigapage 0x4000_0000 (tohost), supervisor, RW
        f"  li    x8, {((0x40000000 >> 12) << 10) | 0x1 | 0x2 | 0x4 | 0x40 | 0x80}",
        "  sd    x8, 8(x5)",
    ]
    # program gigapage is 0x8000_0000 (VPN2 = 2)
    if level == "giga":
        lines += [f"  li    x8, {((0x80000000 >> 12) << 10) | base_flags}",
                  "  sd    x8, 16(x5)"]
    else:
        lines += ["  srli  x8, x6, 12", "  slli  x8, x8, 10", "  ori   x8, x8, 1",
                  "  sd    x8, 16(x5)"]
        if level == "mega":
            # 512 megapages cover the gigapage
            lines += ["  li    x9, 0", "  li    x10, 512",
                      f"  li    x11, {((0x80000000 >> 12) << 10) | base_flags}",
                      "  mv    x12, x6",
                      "1:", "  sd    x11, 0(x12)", "  li    x13, 1 << 19", "  add   x11, x11, x13",
                      "  addi  x12, x12, 8", "  addi  x9, x9, 1", "  bltu  x9, x10, 1b"]
        else:
            # first megapage (the program) in 4 KiB pages, the rest as megapages
            lines += ["  srli  x8, x7, 12", "  slli  x8, x8, 10", "  ori   x8, x8, 1",
                      "  sd    x8, 0(x6)",
                      "  li    x9, 0", "  li    x10, 512",
                      f"  li    x11, {((0x80000000 >> 12) << 10) | base_flags}",
                      "  mv    x12, x7",
                      "1:", "  sd    x11, 0(x12)", "  li    x13, 1 << 10", "  add   x11, x11, x13",
                      "  addi  x12, x12, 8", "  addi  x9, x9, 1", "  bltu  x9, x10, 1b",
                      "  li    x9, 1",
                      f"  li    x11, {(((0x80000000 + (1 << 21)) >> 12) << 10) | base_flags}",
                      "  addi  x12, x6, 8",
                      "2:", "  sd    x11, 0(x12)", "  li    x13, 1 << 19", "  add   x11, x11, x13",
                      "  addi  x12, x12, 8", "  addi  x9, x9, 1", "  bltu  x9, x10, 2b"]
    if perm_u:
        # the handlers are on user pages, which S-mode cannot execute: no delegation
        lines.append("  csrw  medeleg, zero")
    if ad_clear:
        # hardware A/D update (Svadu: menvcfg.ADUE, bit 61, for Spike; the core updates A
        # and D in hardware and ignores the bit)
        lines += ["  li    x8, 1 << 61", "  csrs  menvcfg, x8"]
    lines += [f"  li    x8, {(8 << 60) | (1 << 44)}", "  srli  x9, x5, 12", "  or    x8, x8, x9",
              "  csrw  satp, x8", "  sfence.vma"]
    if sum_mxr:
        lines += [f"  li    x8, {(sum_mxr & 1) << 18 | (sum_mxr >> 1) << 19}",
                  "  csrs  mstatus, x8"]
    return lines, perm_u


def generate_priv(name, seed, vm):
    """Assembly text of rand_su_<seed> (vm False) or rand_vm_<seed> (vm True)."""
    gen = PrivGen(seed)
    out = [HEADER.format(name=name, seed=seed)]
    # decided before the stream so that the directive stays near the top of the file
    vm_lines, user_ok = vm_setup(gen) if vm else ([], False)
    if vm and gen.ad_clear:
        out.insert(0, "/* ELM_SPIKE_ISA: rv64imafdc_zicsr_zifencei_zicntr_svadu */")
    out.append(PRIV_SETUP.format(deleg=gen.deleg, mcounteren=gen.mcounteren,
                                 scounteren=gen.scounteren))
    for reg in POOL:
        gen.emit(f"li x{reg}, {gen.value()}")
    if vm:
        gen.lines += vm_lines
        # U-mode needs U pages, S-mode needs pages without U: a stream uses one of them
        modes = [MODE_U] if user_ok else [MODE_S]
        for _ in range(6):
            gen.switch(gen.rnd.choice(modes))
            gen.body(100)
        gen.switch(MODE_M)
        gen.lines.append("  csrw  satp, zero")
        gen.lines.append("  sfence.vma")
    else:
        gen.program(6, 100)
    out += gen.lines
    out.append(f"  li    x3, {gen.traps}")
    out.append("  beq   x31, x3, 2f")
    out.append("  li    t5, 2")
    out.append("  j     elm_fail")
    out.append("2:")
    out.append("  j     elm_pass")
    for sub in gen.subs:
        out += sub
    out.append(PRIV_HANDLERS)
    if vm:
        out.append(VM_TABLES)
    out.append("  .data")
    out.append("  .balign 16")
    out.append("rand_data:")
    for _ in range(WINDOW // 8):
        out.append(f"  .dword 0x{gen.rnd.getrandbits(64):016x}")
    return "\n".join(out) + "\n"


def generate(name):
    """Return the assembly text of test name (rand_<seed>, rand_fp_<seed>, rand_su_<seed>,
    rand_vm_<seed> or rand_vmp_<seed>)."""
    if name.startswith("rand_vmp_"):
        import gen_random_vmp  # pylint: disable=import-outside-toplevel
        try:
            seed = int(name[len("rand_vmp_"):])
        except ValueError as exc:
            raise SystemExit(f"gen_random_test: bad test name {name!r}") from exc
        return gen_random_vmp.generate_vmp(name, seed)
    for prefix, vm in (("rand_su_", False), ("rand_vm_", True)):
        if name.startswith(prefix):
            try:
                seed = int(name[len(prefix):])
            except ValueError as exc:
                raise SystemExit(f"gen_random_test: bad test name {name!r}") from exc
            return generate_priv(name, seed, vm)
    fp = name.startswith("rand_fp_")
    atomics = name.startswith("rand_amo_")
    trig = name.startswith("rand_trig_")
    try:
        seed = int(name.split("_", 2 if (fp or atomics or trig) else 1)[-1])
    except (IndexError, ValueError) as exc:
        raise SystemExit(f"gen_random_test: bad test name {name!r} "
                         "(want rand_<int>, rand_fp_<int>, rand_amo_<int> or "
                         "rand_trig_<int>)") from exc
    gen = Gen(seed, fp, atomics, trig)
    out = [HEADER.format(name=name, seed=seed)]
    for reg in POOL:
        gen.emit(f"li x{reg}, {gen.value()}")
    if fp:
        for _ in range(32):
            gen.fp_load_corner()
    gen.body(700)
    if trig:
        out += gen.trig_setup()
    out += gen.lines
    out.append(f"  li    x3, {gen.traps}")
    # With triggers the breakpoints add to the generated traps (Spike decides the count).
    out.append(f"  {'bgeu  x31, x3, 2f' if trig else 'beq   x31, x3, 2f'}")
    out.append("  li    t5, 2")
    out.append("  j     elm_fail")
    out.append("2:")
    out.append("  j     elm_pass")
    for sub in gen.subs:
        out += sub
    out.append(HANDLER)
    out.append("  .data")
    out.append("  .balign 16")
    out.append("rand_data:")
    for _ in range(WINDOW // 8):
        out.append(f"  .dword 0x{gen.rnd.getrandbits(64):016x}")
    if fp:
        out.append("  .balign 16")
        out.append("rand_fp_corners:")
        out += [f"  .dword 0x{v:016x}" for v in FP_CORNERS_D]
        out += [f"  .word 0x{v:08x}" for v in FP_CORNERS_S]
    return "\n".join(out) + "\n"


def write_test(name, path):
    """Write test name to path."""
    with open(path, "w", encoding="utf-8") as fh:
        fh.write(generate(name))


def main():
    ap = argparse.ArgumentParser(description="generate a random test")
    ap.add_argument("name", help="rand_<seed>")
    ap.add_argument("-o", "--output", required=True)
    args = ap.parse_args()
    write_test(args.name, args.output)
    return 0


if __name__ == "__main__":
    sys.exit(main())
