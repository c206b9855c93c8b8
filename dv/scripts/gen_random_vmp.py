"""Random Sv39 permission streams for the Elmwood top-level tests (rand_vmp_<seed>).

Called by gen_random_test.generate for a name rand_vmp_<seed>; the program is a deterministic
function of the seed and is compared with Spike on every retired instruction.

Address spaces (satp Sv39, ASID 1, built by M-mode before the stream):
  - the program's gigapage at its physical address, never a U page (S-mode code, the S trap
    handler, the data window and the page tables), leaf level and A/D as in rand_vm;
  - the same memory again at VA 0x10_8000_0000, one 1 GiB U page (U-mode code and data
    window); the M handler moves the return address and sp between the two at each segment
    change, and both handlers read the trapping parcel through the low 32 bits of the epc;
  - test pages with random permissions: two 1 GiB pages (VPN2 3 and 5), 2 MiB pages, one of
    them misaligned (a page fault whatever the access), 4 KiB pages, and 4 KiB pages that
    start invalid and are mapped on demand. Each leaf has a random legal R/W/X combination
    or, rarely, a reserved one with W and no R; U random; A and D each clear on some pages
    (hardware update: Spike runs with Svadu and menvcfg.ADUE set). Every access goes to a
    4 KiB frame of its own in a scratch area whose first word is RET (in the image).
Streams: S- and U-mode segments of the rand_su mix with test-page loads, stores, AMOs, LR/SC
and jumps into test pages (JALR, the page's RET returns); S-mode toggles sstatus.SUM and MXR
between blocks; M-mode segments set mstatus.MPRV with MPP = S or U and access test pages
through translation (after a trap MRET leaves MPP = U, which the model follows).
Trap handlers (M, and S when the seed delegates page faults): a page fault inside the
demand-paged range whose shadow PTE is still pending writes that PTE, clears the shadow,
runs SFENCE.VMA by address and retries; every other fault is counted in x31 and skipped (a
fetch fault returns to ra). The generator holds an independent model of the privileged
specification's permission rules and ends the program with a check of the trap count.
Test-page accesses are placed in straight-line code only, so each executes once.
"""
import gen_random_test as grt

ALIAS = 0x10_0000_0000
PTE_V, PTE_R, PTE_W, PTE_X, PTE_U, PTE_G, PTE_A, PTE_D = (1 << i for i in range(8))
SCRATCH_GIGA = 0x8800_0000      # 4 KiB frames of the 1 GiB test pages
SCRATCH_PAGE = 0x8810_0000      # frames of the 4 KiB test pages
SCRATCH_MEGA = 0x8820_0000      # 2 MiB test pages, 2 MiB aligned
VA_GIGA = [3 << 30, 5 << 30]
VA_L1 = 4 << 30                 # level-1 table of the 2 MiB and 4 KiB test pages
MEGA_SLOTS = 5                  # vmp_l1[0..4]: 2 MiB pages, the last one misaligned
L0_SLOT = 8                     # vmp_l1[8]: the level-0 table of the 4 KiB pages
LAZY_BASE = VA_L1 + L0_SLOT * (1 << 21)
PAGE_SLOTS = 8                  # vmp_l0[0..7]: present 4 KiB pages
LAZY_SLOTS = 4                  # vmp_l0[8..11]: demand-paged
RET = 0x00008067
CAUSE_FETCH_PAGE, CAUSE_LOAD_PAGE, CAUSE_STORE_PAGE = 12, 13, 15
SUM_BIT, MXR_BIT, MPRV_BIT = 1 << 18, 1 << 19, 1 << 17
PF_DELEG = (1 << 12) | (1 << 13) | (1 << 15)
# legal R/W/X combinations, and the reserved ones (W without R)
PERM_LEGAL = [PTE_R, PTE_R | PTE_W, PTE_X, PTE_R | PTE_X, PTE_R | PTE_W | PTE_X]
PERM_RESERVED = [PTE_W, PTE_W | PTE_X]


class Page:
    """One test page: its leaf PTE flags, the VA of its frame, and how it is mapped."""

    def __init__(self, va, pa, flags, lazy=False, misaligned=False, kind="page"):
        self.va = va
        self.pa = pa
        self.flags = flags
        self.lazy = lazy
        self.mapped = not lazy
        self.misaligned = misaligned
        self.kind = kind


def page_fault(page, access, mode, sum_bit, mxr_bit):
    """True when the access (fetch, load, store; AMO and SC are stores) from the effective
    mode faults under Sv39 with hardware A/D update (the privileged specification)."""
    f = page.flags if page.mapped else 0
    if not f & PTE_V or (f & PTE_W and not f & PTE_R) or page.misaligned:
        return True
    if access == "fetch":
        ok = bool(f & PTE_X)
    elif access == "load":
        ok = bool(f & PTE_R) or (bool(f & PTE_X) and mxr_bit)
    else:
        ok = bool(f & PTE_W)
    if mode == grt.MODE_U:
        ok = ok and bool(f & PTE_U)
    elif f & PTE_U:
        ok = ok and access != "fetch" and sum_bit
    return not ok


def random_flags(rnd):
    """Leaf flags: mostly legal R/W/X, sometimes reserved; U, A and D random."""
    perm = rnd.choice(PERM_RESERVED) if rnd.random() < 0.1 else rnd.choice(PERM_LEGAL)
    flags = PTE_V | perm
    if rnd.random() < 0.5:
        flags |= PTE_U
    if rnd.random() < 0.7:
        flags |= PTE_A
    if rnd.random() < 0.7:
        flags |= PTE_D
    return flags


def pte(pa, flags):
    return ((pa >> 12) << 10) | flags


class VmpGen(grt.PrivGen):
    """rand_su streams in S, U and M (MPRV) segments over random-permission test pages."""

    def __init__(self, seed):
        super().__init__(seed)
        if self.rnd.random() < 0.5:
            self.deleg |= PF_DELEG
        self.pages = []
        self.faults = 0
        self.sum_bit = False
        self.mxr_bit = False
        self.mprv_mode = None       # effective mode of M-mode loads and stores with MPRV
        r = self.rnd
        for i, va in enumerate(VA_GIGA):
            frame = SCRATCH_GIGA + i * 4096
            self.pages.append(Page(va + (frame - 0x8000_0000), frame, random_flags(r),
                                   kind="giga"))
        for i in range(MEGA_SLOTS):
            frame = SCRATCH_MEGA + i * (1 << 21)
            mis = i == MEGA_SLOTS - 1
            self.pages.append(Page(VA_L1 + i * (1 << 21), frame, random_flags(r),
                                   misaligned=mis, kind="mega"))
        for i in range(PAGE_SLOTS + LAZY_SLOTS):
            frame = SCRATCH_PAGE + i * 4096
            self.pages.append(Page(LAZY_BASE + i * 4096, frame, random_flags(r),
                                   lazy=i >= PAGE_SLOTS))

    # ---- test-page accesses (straight-line code only) -------------------------------
    def tmp_reg(self):
        while True:
            reg = self.reg()
            if reg != "x1":
                return reg

    def eff_mode(self):
        return self.mprv_mode if self.mode == grt.MODE_M else self.mode

    def model(self, page, access):
        """Follow the handlers: a pending demand page is mapped once and the access retried;
        a fault is counted. After an M-mode trap MRET leaves MPP = U."""
        while True:
            if not page_fault(page, access, self.eff_mode(), self.sum_bit, self.mxr_bit):
                return
            if self.mode == grt.MODE_M:
                self.mprv_mode = grt.MODE_U
            if page.lazy and not page.mapped:
                page.mapped = True
                continue
            self.faults += 1
            return

    def vm_access(self):
        r = self.rnd
        page = r.choice(self.pages)
        tmp = self.tmp_reg()
        kinds = ["load", "store", "amo", "lr"] + (["fetch"] if self.mode != grt.MODE_M else [])
        kind = r.choice(kinds)
        if kind == "fetch":
            self.emit(f"li {tmp}, {page.va}")
            self.emit(f"jalr x1, 0({tmp})")
            self.model(page, "fetch")
            return
        if kind in ("load", "store"):
            op, size = r.choice(grt.LOADS if kind == "load" else grt.STORES)
        else:
            width, size = r.choice([("w", 4), ("d", 8)])
        off = r.randrange(64, 4096, size)
        self.emit(f"li {tmp}, {page.va + off}")
        if kind in ("load", "store"):
            self.emit(f"{op} {self.reg()}, 0({tmp})")
            self.model(page, kind)
        elif kind == "amo":
            op = r.choice(grt.AMOS)
            self.emit(f"{op}.{width}{r.choice(grt.ORDER)} {self.reg()}, {self.reg()}, ({tmp})")
            self.model(page, "store")
        else:
            dst = self.reg()
            while dst == tmp:
                dst = self.reg()
            self.emit(f"lr.{width} {dst}, ({tmp})")
            faulted = self.faults
            self.model(page, "load")
            if self.faults == faulted and not page_fault(page, "store", self.eff_mode(),
                                                         self.sum_bit, self.mxr_bit):
                # the reservation is held: the SC succeeds on both sides
                self.emit(f"sc.{width} {self.reg()}, {self.reg()}, ({tmp})")

    def vm_toggle(self):
        """SUM or MXR set or cleared (sstatus in S-mode, mstatus in M-mode)."""
        r = self.rnd
        if self.mode == grt.MODE_U:
            self.alu()
            return
        bit = r.choice([SUM_BIT, MXR_BIT])
        on = r.random() < 0.5
        tmp = self.tmp_reg()
        csr = "sstatus" if self.mode == grt.MODE_S else "mstatus"
        self.emit(f"li {tmp}, {bit}")
        self.emit(f"{'csrs' if on else 'csrc'} {csr}, {tmp}")
        if bit == SUM_BIT:
            self.sum_bit = on
        else:
            self.mxr_bit = on

    def sfence(self):
        """An SFENCE.VMA of a random kind in S-mode (nothing changed: ordering only)."""
        if self.mode != grt.MODE_S:
            self.alu()
            return
        r = self.rnd
        page = r.choice(self.pages)
        tmp = self.tmp_reg()
        kind = r.randrange(3)
        if kind == 0:
            self.emit("sfence.vma")
        elif kind == 1:
            self.emit(f"li {tmp}, {page.va}")
            self.emit(f"sfence.vma {tmp}")
        else:
            self.emit(f"li {tmp}, 1")
            self.emit(f"sfence.vma zero, {tmp}")

    def body_vm(self, count):
        choices = [(self.simple, 50), (self.fwd_branch, 8), (self.loop, 5), (self.jump, 5),
                   (self.call, 3), (self.trap, 5), (self.vm_access, 20), (self.vm_toggle, 3),
                   (self.sfence, 1)]
        funcs = [f for f, _ in choices]
        weights = [w for _, w in choices]
        for _ in range(count):
            self.rnd.choices(funcs, weights)[0]()

    def mprv_block(self, count):
        """M-mode loads and stores through translation with MPRV and MPP = S or U."""
        r = self.rnd
        mpp = r.choice([grt.MODE_S, grt.MODE_U])
        tmp = self.tmp_reg()
        self.emit(f"li {tmp}, 0x1800")
        self.emit(f"csrc mstatus, {tmp}")
        self.emit(f"li {tmp}, {MPRV_BIT | (mpp << 11)}")
        self.emit(f"csrs mstatus, {tmp}")
        self.mprv_mode = mpp
        for _ in range(count):
            pick = r.random()
            if pick < 0.6:
                self.vm_access()
            elif pick < 0.7:
                self.vm_toggle()
            elif pick < 0.8:
                # MPP again (a trap has left it U)
                mpp = r.choice([grt.MODE_S, grt.MODE_U])
                self.emit(f"li {tmp}, 0x1800")
                self.emit(f"csrc mstatus, {tmp}")
                self.emit(f"li {tmp}, {mpp << 11}")
                self.emit(f"csrs mstatus, {tmp}")
                self.mprv_mode = mpp
            else:
                self.alu()
        self.emit(f"li {tmp}, {MPRV_BIT}")
        self.emit(f"csrc mstatus, {tmp}")
        self.mprv_mode = None

    def program(self, segments, per_segment):
        for _ in range(segments):
            mode = self.rnd.choice([grt.MODE_S, grt.MODE_S, grt.MODE_U, grt.MODE_U, grt.MODE_M])
            self.switch(mode)
            if mode == grt.MODE_M:
                self.mprv_block(per_segment // 4)
            else:
                self.body_vm(per_segment)
        self.switch(grt.MODE_M)


def table_setup(gen):
    """M-mode code that maps the alias gigapage and the test pages and writes the shadow PTEs
    of the demand-paged range."""
    lines = ["  /* alias gigapage (U code and data), test pages, demand-page shadows */",
             "  la    x5, vm_root",
             "  la    x6, vmp_l1",
             "  la    x7, vmp_l0",
             "  la    x10, vmp_shadow",
             f"  li    x8, {pte(0x8000_0000, PTE_V | PTE_R | PTE_W | PTE_X | PTE_U | PTE_A | PTE_D)}",
             f"  sd    x8, {(ALIAS + 0x8000_0000) >> 30 << 3}(x5)",
             "  srli  x8, x6, 12", "  slli  x8, x8, 10", "  ori   x8, x8, 1",
             f"  sd    x8, {VA_L1 >> 30 << 3}(x5)",
             "  srli  x8, x7, 12", "  slli  x8, x8, 10", "  ori   x8, x8, 1",
             f"  sd    x8, {L0_SLOT * 8}(x6)"]
    for page in gen.pages:
        if page.kind == "giga":
            value = pte(0x8000_0000, page.flags)
            lines += [f"  li    x8, {value}", f"  sd    x8, {page.va >> 30 << 3}(x5)"]
        elif page.kind == "mega":
            value = pte(page.pa + (4096 if page.misaligned else 0), page.flags)
            lines += [f"  li    x8, {value}",
                      f"  sd    x8, {((page.va - VA_L1) >> 21) * 8}(x6)"]
        else:
            slot = (page.va - LAZY_BASE) >> 12
            lines += [f"  li    x8, {pte(page.pa, page.flags)}",
                      f"  sd    x8, {slot * 8}({'x10' if page.lazy else 'x7'})"]
    lines += ["  li    x8, 1 << 61", "  csrs  menvcfg, x8", "  sfence.vma"]
    return lines


VMP_HANDLERS = f"""
/* M-mode handler. A segment change (x30 = 0x5a0 + mode) enters the mode at x3, with x3 and
 * sp moved to the alias gigapage for U-mode. A page fault in the demand-paged range whose
 * shadow PTE is pending maps it and retries; any other trap is counted in x31 and skipped
 * (a fetch page fault returns to ra). x5 is kept in mscratch. */
  .balign 4
  .globl elm_trap_vector
elm_trap_vector:
  csrw  mscratch, x5
  andi  x4, x30, -4
  addi  x4, x4, -0x5a0
  bnez  x4, 4f
  li    x4, 0x1800
  csrc  mstatus, x4
  andi  x4, x30, 3
  slli  x4, x4, 11
  csrs  mstatus, x4
  slli  x3, x3, 32
  srli  x3, x3, 32
  slli  sp, sp, 32
  srli  sp, sp, 32
  andi  x4, x30, 3
  bnez  x4, 1f
  li    x5, {ALIAS}
  or    x3, x3, x5
  or    sp, sp, x5
1:
  csrw  mepc, x3
  li    x30, 0
  csrr  x5, mscratch
  mret
4:
  csrr  x4, mcause
  addi  x5, x4, -{CAUSE_FETCH_PAGE}
  beqz  x5, 5f
  addi  x5, x4, -{CAUSE_LOAD_PAGE}
  beqz  x5, 5f
  addi  x5, x4, -{CAUSE_STORE_PAGE}
  bnez  x5, 6f
5:
  csrr  x4, mtval
  li    x5, {LAZY_BASE}
  sub   x4, x4, x5
  srli  x5, x4, 21
  bnez  x5, 6f
  srli  x4, x4, 12
  slli  x4, x4, 3
  la    x5, vmp_shadow
  add   x5, x5, x4
  ld    x3, 0(x5)
  beqz  x3, 6f
  sd    zero, 0(x5)
  addi  x5, x5, -2048
  sd    x3, -2048(x5)
  csrr  x4, mtval
  sfence.vma x4
  csrr  x5, mscratch
  mret
6:
  addi  x31, x31, 1
  csrr  x3, mtval
  csrr  x4, mcause
  addi  x4, x4, -{CAUSE_FETCH_PAGE}
  bnez  x4, 7f
  csrw  mepc, x1
  csrr  x5, mscratch
  mret
7:
  csrr  x3, mepc
  slli  x4, x3, 32
  srli  x4, x4, 32
  lhu   x4, 0(x4)
  andi  x4, x4, 3
  addi  x3, x3, 2
  addi  x4, x4, -3
  bnez  x4, 8f
  addi  x3, x3, 2
8:
  csrw  mepc, x3
  csrr  x5, mscratch
  mret

/* S-mode handler: a segment change is forwarded to M-mode; page faults and other traps as
 * in the M handler, through the identity map (x5 kept in sscratch). */
  .balign 4
s_trap_vector:
  csrw  sscratch, x5
  andi  x4, x30, -4
  addi  x4, x4, -0x5a0
  bnez  x4, 4f
  csrr  x5, sscratch
  ecall
4:
  csrr  x4, scause
  addi  x5, x4, -{CAUSE_FETCH_PAGE}
  beqz  x5, 5f
  addi  x5, x4, -{CAUSE_LOAD_PAGE}
  beqz  x5, 5f
  addi  x5, x4, -{CAUSE_STORE_PAGE}
  bnez  x5, 6f
5:
  csrr  x4, stval
  li    x5, {LAZY_BASE}
  sub   x4, x4, x5
  srli  x5, x4, 21
  bnez  x5, 6f
  srli  x4, x4, 12
  slli  x4, x4, 3
  la    x5, vmp_shadow
  add   x5, x5, x4
  ld    x3, 0(x5)
  beqz  x3, 6f
  sd    zero, 0(x5)
  addi  x5, x5, -2048
  sd    x3, -2048(x5)
  csrr  x4, stval
  sfence.vma x4
  csrr  x5, sscratch
  sret
6:
  addi  x31, x31, 1
  csrr  x3, stval
  csrr  x4, scause
  addi  x4, x4, -{CAUSE_FETCH_PAGE}
  bnez  x4, 7f
  csrw  sepc, x1
  csrr  x5, sscratch
  sret
7:
  csrr  x3, sepc
  slli  x4, x3, 32
  srli  x4, x4, 32
  lhu   x4, 0(x4)
  andi  x4, x4, 3
  addi  x3, x3, 2
  addi  x4, x4, -3
  bnez  x4, 8f
  addi  x3, x3, 2
8:
  csrw  sepc, x3
  csrr  x5, sscratch
  sret
"""

VMP_TABLES = """  .section .data.pt, "aw", @progbits
  .balign 4096
vm_root:
  .zero 4096
vm_l1:
  .zero 4096
vm_l0:
  .zero 4096
vmp_l1:
  .zero 4096
vmp_l0:
  .zero 4096
vmp_shadow:
  .zero 4096
  .text
"""


def generate_vmp(name, seed):
    """Assembly text of rand_vmp_<seed>."""
    gen = VmpGen(seed)
    # The RET of every frame is part of the image (sections at the frames' addresses), not
    # stored by the program: the I-cache would otherwise fetch a line that is dirty in the
    # D-cache.
    starts = " ".join(f"-Wl,--section-start=.vmpf{i}=0x{page.pa:x}"
                      for i, page in enumerate(gen.pages))
    out = ["/* ELM_SPIKE_ISA: rv64imafdc_zicsr_zifencei_zicntr_svadu */",
           f"/* ELM_LDFLAGS: {starts} */",
           grt.HEADER.format(name=name, seed=seed)]
    vm_lines, _ = grt.vm_setup(gen, supervisor_only=True)
    gen.sum_bit = bool(gen.sum_mxr & 1)
    gen.mxr_bit = bool(gen.sum_mxr & 2)
    out.append(grt.PRIV_SETUP.format(deleg=gen.deleg, mcounteren=gen.mcounteren,
                                     scounteren=gen.scounteren))
    for reg in grt.POOL:
        gen.emit(f"li x{reg}, {gen.value()}")
    gen.lines += table_setup(gen)
    gen.lines += vm_lines
    gen.program(8, 70)
    gen.lines.append("  csrw  satp, zero")
    gen.lines.append("  sfence.vma")
    out += gen.lines
    out.append(f"  li    x3, {gen.traps + gen.faults}")
    out.append("  beq   x31, x3, 2f")
    out.append("  li    t5, 2")
    out.append("  j     elm_fail")
    out.append("2:")
    out.append("  j     elm_pass")
    for sub in gen.subs:
        out += sub
    out.append(VMP_HANDLERS)
    out.append(VMP_TABLES)
    for i in range(len(gen.pages)):
        out += [f"  .section .vmpf{i}, \"a\", @progbits", f"  .word 0x{RET:08x}"]
    out.append("  .data")
    out.append("  .balign 16")
    out.append("rand_data:")
    for _ in range(grt.WINDOW // 8):
        out.append(f"  .dword 0x{gen.rnd.getrandbits(64):016x}")
    return "\n".join(out) + "\n"
