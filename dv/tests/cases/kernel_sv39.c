/*
 * kernel_sv39.c - an S-mode kernel with Sv39 user processes.
 *
 * M-mode (main): PMP entry 0 forbids one 4 KiB page (NAPOT at the grain), entry 1 opens
 * everything else (NAPOT over the whole space); medeleg hands illegal instructions, U-mode
 * ECALLs, access faults and page faults to S; MRET enters the kernel in S-mode.
 * S-mode kernel: builds one Sv39 tree per process (ASIDs 1 and 2): kernel gigapages for the
 * device space and main memory (global, not U), a 2 MiB user megapage for data and stack,
 * a shared 4 KiB user code page, a demand-paged 4 KiB page and a page on the PMP-forbidden
 * frame. It runs the two processes round-robin at each yield, switching satp (no flush: the
 * ASIDs keep the trees apart). Traps from U are serviced:
 *   - page fault on the demand page: a frame from the pool is mapped, SFENCE.VMA by
 *     address and ASID, and the access is retried;
 *   - access fault from PMP and illegal instruction: the cause goes to the process's t6,
 *     the instruction is skipped;
 *   - instruction page fault of a jump to 2^63 (not a valid Sv39 address; epc = tval =
 *     the target): the cause goes to t6, the process resumes at its return address;
 *   - ECALL: yield, report a value (checked against the expected sequence), exit.
 * At process 2's second yield the kernel remaps its demand page to a marker frame and
 * flushes with SFENCE.VMA by ASID only; process 2 must then read the marker and process 1
 * its own value. When a process exits its ASID is flushed. The kernel ends the test when
 * both have exited and every count matches.
 * Atomics: both trees map one shared 4 KiB user page. Each process adds to a shared counter
 * with AMOADD, adds its id to a second shared word in an LR/SC loop, and runs AMOSWAP, AMOOR
 * and AMOADD.W on its private megapage; after a yield both read the shared words, whose
 * values fix the order in which the processes ran.
 * FP state: sstatus.FS is Off whenever a process is started or resumed. Its first FP
 * instruction is an illegal-instruction trap; the kernel reads the instruction through SUM,
 * and for an FP opcode (or an fflags/frm/fcsr access) loads the process's saved FP registers
 * and fcsr (zeros before its first use), sets FS to Clean and retries the instruction. At a
 * context switch the state is saved only when FS is Dirty. The processes compute with FP
 * across a yield (one inexact divide, one exact) and report results and fflags.
 * All PTEs are written with A (and D where writable) set: Spike does not update them.
 */
#include <stdint.h>

#include "elm_test.h"

#define PTE_V 0x001u
#define PTE_R 0x002u
#define PTE_W 0x004u
#define PTE_X 0x008u
#define PTE_U 0x010u
#define PTE_G 0x020u
#define PTE_A 0x040u
#define PTE_D 0x080u

#define SATP_SV39 (8ull << 60)
#define PAGE 4096u
#define MEGA (2u << 20)

#define VA_CODE 0x400000ull   /* VPN1 2, VPN0 0 */
#define VA_DATA 0x600000ull   /* VPN1 3: megapage */
#define VA_DEMAND 0x800000ull /* VPN1 4, VPN0 0 */
#define VA_PMP 0x900000ull    /* VPN1 4, VPN0 256 */
#define PA_DATA0 0x80400000ull
#define MARKER 0x5a5a5a5a12345678ull

#define NPROC 2
#define NREPORT 12
#define VA_SHARED 0x801000ull /* VPN1 4, VPN0 1: the same frame in both trees */
#define FAR_TARGET 0x8000000000000000ull
#define POOL_PAGES 4

#define CAUSE_ILLEGAL 2
#define CAUSE_LOAD_ACCESS 5
#define CAUSE_STORE_ACCESS 7
#define CAUSE_ECALL_U 8
#define CAUSE_FETCH_PAGE 12
#define CAUSE_LOAD_PAGE 13
#define CAUSE_STORE_PAGE 15

#define REG_RA 1
#define REG_T6 31
#define REG_A0 10
#define REG_A7 17
#define REG_SP 2

#define SSTATUS_FS 0x6000ull
#define SSTATUS_FS_CLEAN 0x4000ull
#define SSTATUS_FS_DIRTY 0x6000ull
#define SSTATUS_SUM 0x40000ull

/* Process context: layout shared with the trap entry below (regs at 0, sepc at 256, kernel
 * stack at 264). */
struct ctx {
  uint64_t regs[32];
  uint64_t sepc;
  uint64_t ksp;
  uint64_t satp;
  uint64_t pid;
  uint64_t yields;
  uint64_t reports;
  uint64_t live;
  uint64_t fregs[32];
  uint64_t fcsr;
  uint64_t fp_valid;
};

static struct ctx procs[NPROC];
static uint64_t root[NPROC][512] __attribute__((aligned(PAGE)));
static uint64_t l1[NPROC][512] __attribute__((aligned(PAGE)));
static uint64_t l0_code[512] __attribute__((aligned(PAGE)));
static uint64_t l0_dem[NPROC][512] __attribute__((aligned(PAGE)));
static uint8_t pool[POOL_PAGES][PAGE] __attribute__((aligned(PAGE)));
static uint64_t marker_page[512] __attribute__((aligned(PAGE)));
static uint64_t shared_page[512] __attribute__((aligned(PAGE)));
static uint8_t forbidden[PAGE] __attribute__((aligned(PAGE)));
static uint8_t kstack[4096] __attribute__((aligned(16)));
static unsigned pool_next;
static unsigned n_page_faults;
static unsigned n_access_faults;
static unsigned n_illegal;
static unsigned n_fp_traps;

extern char user_entry[];
extern void s_trap_entry(void);
extern void resume_user(struct ctx *c) __attribute__((noreturn));

static inline uint64_t pte_leaf(uint64_t pa, uint64_t flags)
{
  return ((pa >> 12) << 10) | flags | PTE_V | PTE_A;
}

static inline uint64_t pte_table(const void *next)
{
  return (((uint64_t)(uintptr_t)next >> 12) << 10) | PTE_V;
}

static inline void sfence_va_asid(uint64_t va, uint64_t asid)
{
  __asm__ volatile("sfence.vma %0, %1" : : "r"(va), "r"(asid) : "memory");
}

static inline void sfence_asid(uint64_t asid)
{
  __asm__ volatile("sfence.vma zero, %0" : : "r"(asid) : "memory");
}

static void fail(uint64_t code) { elm_fail(code); }

static uint64_t expected(uint64_t pid, uint64_t k)
{
  switch (k) {
  case 0: {
    uint64_t s = 0;
    for (uint64_t i = 0; i < 64; i++) {
      s += (pid << 8) + i;
    }
    return s;
  }
  case 1:
    return (pid << 12) | 0x77;
  case 2:
    return (pid == 2) ? MARKER : ((pid << 12) | 0x77);
  case 3:
    return CAUSE_LOAD_ACCESS;
  case 4:
    return CAUSE_STORE_ACCESS;
  case 5:
    return CAUSE_ILLEGAL;
  case 6:
    return CAUSE_FETCH_PAGE;
  case 7:
    /* old shared counter (process 1 runs first), private word after swap, or, add.w */
    return ((pid - 1) << 16) | (0x20 + pid);
  case 8:
    /* shared counter 2; LR/SC sum 1 + 2 */
    return (2ull << 16) | 3;
  case 9:
    /* 4 * pid + 3 as binary64: 7.0 and 11.0 */
    return (pid == 1) ? 0x401C000000000000ull : 0x4026000000000000ull;
  case 10:
    /* fflags: 1/3 is inexact, 2/4 is exact */
    return (pid == 1) ? 0x1 : 0x0;
  default:
    /* pid / (pid + 2), round to nearest even: 1/3 and 0.5 */
    return (pid == 1) ? 0x3FD5555555555555ull : 0x3FE0000000000000ull;
  }
}

static uint64_t read_sstatus(void)
{
  uint64_t v;
  __asm__ volatile("csrr %0, sstatus" : "=r"(v));
  return v;
}

#define FP_SAVE(n) "fsd f" #n ", " #n "*8(%0)\n"
#define FP_LOAD(n) "fld f" #n ", " #n "*8(%0)\n"
#define FP_8(op, a, b, c, d, e, f, g, h) op(a) op(b) op(c) op(d) op(e) op(f) op(g) op(h)

/* Context switch: the FP state of the process leaving is saved only when FS is Dirty; FS is
 * then Off, so that the next process traps at its first FP instruction. */
static void fp_switch_out(struct ctx *c)
{
  if ((read_sstatus() & SSTATUS_FS) == SSTATUS_FS_DIRTY) {
    __asm__ volatile(FP_8(FP_SAVE, 0, 1, 2, 3, 4, 5, 6, 7) FP_8(FP_SAVE, 8, 9, 10, 11, 12, 13,
                                                              14, 15)
                         FP_8(FP_SAVE, 16, 17, 18, 19, 20, 21, 22, 23)
                             FP_8(FP_SAVE, 24, 25, 26, 27, 28, 29, 30, 31)
                     :
                     : "r"(c->fregs)
                     : "memory");
    __asm__ volatile("frcsr %0" : "=r"(c->fcsr));
    c->fp_valid = 1;
  }
  __asm__ volatile("csrc sstatus, %0" : : "r"(SSTATUS_FS) : "memory");
}

/* First FP instruction with FS Off: load the process's state (zeros before its first use),
 * FS Clean. */
static void fp_switch_in(struct ctx *c)
{
  if (!c->fp_valid) {
    for (unsigned i = 0; i < 32; i++) {
      c->fregs[i] = 0;
    }
    c->fcsr = 0;
  }
  __asm__ volatile("csrs sstatus, %0" : : "r"(SSTATUS_FS_DIRTY) : "memory");
  __asm__ volatile(FP_8(FP_LOAD, 0, 1, 2, 3, 4, 5, 6, 7) FP_8(FP_LOAD, 8, 9, 10, 11, 12, 13, 14,
                                                            15)
                       FP_8(FP_LOAD, 16, 17, 18, 19, 20, 21, 22, 23)
                           FP_8(FP_LOAD, 24, 25, 26, 27, 28, 29, 30, 31)
                   :
                   : "r"(c->fregs)
                   : "memory");
  __asm__ volatile("fscsr %0" : : "r"(c->fcsr));
  __asm__ volatile("csrc sstatus, %0" : : "r"(SSTATUS_FS) : "memory");
  __asm__ volatile("csrs sstatus, %0" : : "r"(SSTATUS_FS_CLEAN) : "memory");
}

/* The trapping instruction, read from the user code page with SUM set. */
static uint32_t user_insn(uint64_t va)
{
  uint64_t lo;
  uint64_t hi;
  __asm__ volatile("csrs sstatus, %2\n\t"
                   "lhu %0, 0(%3)\n\t"
                   "lhu %1, 2(%3)\n\t"
                   "csrc sstatus, %2"
                   : "=&r"(lo), "=&r"(hi)
                   : "r"(SSTATUS_SUM), "r"(va)
                   : "memory");
  return (uint32_t)(lo | (hi << 16));
}

/* An F/D instruction: LOAD-FP, STORE-FP, the fused forms, OP-FP, or a CSR instruction on
 * fflags, frm or fcsr. */
static int is_fp_insn(uint32_t insn)
{
  uint32_t opcode = insn & 0x7f;
  uint32_t csr = insn >> 20;
  if ((insn & 3) != 3) {
    return 0;
  }
  if (opcode == 0x07 || opcode == 0x27 || opcode == 0x43 || opcode == 0x47 ||
      opcode == 0x4b || opcode == 0x4f || opcode == 0x53) {
    return 1;
  }
  return opcode == 0x73 && ((insn >> 12) & 3) != 0 && csr >= 1 && csr <= 3;
}

static void build_tables(void)
{
  l0_code[0] = pte_leaf((uint64_t)(uintptr_t)user_entry, PTE_R | PTE_X | PTE_U);
  for (unsigned p = 0; p < NPROC; p++) {
    root[p][0] = pte_table(l1[p]);
    root[p][1] = pte_leaf(0x40000000ull, PTE_R | PTE_W | PTE_D | PTE_G);
    root[p][2] = pte_leaf(0x80000000ull, PTE_R | PTE_W | PTE_X | PTE_D | PTE_G);
    l1[p][2] = pte_table(l0_code);
    l1[p][3] = pte_leaf(PA_DATA0 + (uint64_t)p * MEGA, PTE_R | PTE_W | PTE_U | PTE_D);
    l1[p][4] = pte_table(l0_dem[p]);
    l0_dem[p][0] = 0;
    l0_dem[p][1] = pte_leaf((uint64_t)(uintptr_t)shared_page, PTE_R | PTE_W | PTE_U | PTE_D);
    l0_dem[p][256] = pte_leaf((uint64_t)(uintptr_t)forbidden, PTE_R | PTE_W | PTE_U | PTE_D);
  }
  for (unsigned i = 0; i < 512; i++) {
    marker_page[i] = MARKER;
  }
}

static void init_proc(unsigned p)
{
  struct ctx *c = &procs[p];
  for (unsigned i = 0; i < 32; i++) {
    c->regs[i] = 0;
  }
  c->pid = p + 1;
  c->regs[REG_A0] = c->pid;
  c->regs[REG_SP] = VA_DATA + MEGA - 16;
  c->sepc = VA_CODE;
  c->ksp = (uint64_t)(uintptr_t)(kstack + sizeof(kstack));
  c->satp = SATP_SV39 | (c->pid << 44) | ((uint64_t)(uintptr_t)root[p] >> 12);
  c->yields = 0;
  c->reports = 0;
  c->live = 1;
  c->fp_valid = 0;
}

static void set_satp(uint64_t v)
{
  __asm__ volatile("csrw satp, %0" : : "r"(v) : "memory");
}

static struct ctx *schedule(struct ctx *cur)
{
  unsigned p = (unsigned)(cur - procs);
  fp_switch_out(cur);
  for (unsigned k = 1; k <= NPROC; k++) {
    struct ctx *n = &procs[(p + k) % NPROC];
    if (n->live) {
      set_satp(n->satp);
      return n;
    }
  }
  /* every process has exited */
  /* FP traps: each process at its first FP instruction and again after its FP yield */
  if (n_fp_traps != 2 * NPROC) {
    fail(330 + n_fp_traps);
  }
  if (n_page_faults != NPROC || n_access_faults != 2 * NPROC || n_illegal != NPROC) {
    fail(300 + n_page_faults * 100 + n_access_faults * 10 + n_illegal);
  }
  for (unsigned q = 0; q < NPROC; q++) {
    if (procs[q].reports != NREPORT) {
      fail(290 + q);
    }
  }
  elm_pass();
  return cur;
}

static struct ctx *do_ecall(struct ctx *c)
{
  uint64_t fn = c->regs[REG_A7];
  c->sepc += 4;
  if (fn == 1) {
    c->yields++;
    if (c->pid == 2 && c->yields == 2) {
      /* remap process 2's demand page to the marker frame; flush its ASID only */
      unsigned p = (unsigned)(c - procs);
      l0_dem[p][0] = pte_leaf((uint64_t)(uintptr_t)marker_page, PTE_R | PTE_W | PTE_U | PTE_D);
      sfence_asid(c->pid);
    }
    return schedule(c);
  }
  if (fn == 2) {
    if (c->reports >= NREPORT) {
      fail(280 + c->pid);
    }
    if (c->regs[REG_A0] != expected(c->pid, c->reports)) {
      fail(100 + c->pid * 10 + c->reports);
    }
    c->reports++;
    return c;
  }
  if (fn == 3) {
    c->live = 0;
    sfence_asid(c->pid);
    return schedule(c);
  }
  fail(270);
  return c;
}

struct ctx *kernel_trap(struct ctx *c)
{
  uint64_t cause;
  uint64_t tval;
  __asm__ volatile("csrr %0, scause" : "=r"(cause));
  __asm__ volatile("csrr %0, stval" : "=r"(tval));
  switch (cause) {
  case CAUSE_ECALL_U:
    return do_ecall(c);
  case CAUSE_LOAD_PAGE:
  case CAUSE_STORE_PAGE: {
    unsigned p = (unsigned)(c - procs);
    if (tval < VA_DEMAND || tval >= VA_DEMAND + PAGE || l0_dem[p][0] != 0 ||
        pool_next >= POOL_PAGES) {
      fail(260);
    }
    uint8_t *frame = pool[pool_next++];
    for (unsigned i = 0; i < PAGE; i++) {
      frame[i] = 0;
    }
    l0_dem[p][0] = pte_leaf((uint64_t)(uintptr_t)frame, PTE_R | PTE_W | PTE_U | PTE_D);
    sfence_va_asid(tval, c->pid);
    n_page_faults++;
    return c;
  }
  case CAUSE_LOAD_ACCESS:
  case CAUSE_STORE_ACCESS:
    if (tval < VA_PMP || tval >= VA_PMP + PAGE) {
      fail(250);
    }
    c->regs[REG_T6] = cause;
    c->sepc += 4;
    n_access_faults++;
    return c;
  case CAUSE_ILLEGAL:
    if ((read_sstatus() & SSTATUS_FS) == 0 && is_fp_insn(user_insn(c->sepc))) {
      fp_switch_in(c);
      n_fp_traps++;
      return c;
    }
    c->regs[REG_T6] = cause;
    c->sepc += 4;
    n_illegal++;
    return c;
  case CAUSE_FETCH_PAGE:
    /* a jump beyond the valid virtual addresses: page fault at the target */
    if (tval != FAR_TARGET || c->sepc != FAR_TARGET) {
      fail(240);
    }
    c->regs[REG_T6] = cause;
    c->sepc = c->regs[REG_RA];
    return c;
  default:
    fail(200 + (cause & 0x3f));
    return c;
  }
}

static void kernel_main(void) __attribute__((noreturn, used));
static void kernel_main(void)
{
  __asm__ volatile("csrw stvec, %0" : : "r"(s_trap_entry));
  build_tables();
  for (unsigned p = 0; p < NPROC; p++) {
    init_proc(p);
  }
  /* return to U with SPP = U and SPIE = 0; FS Off until a process uses FP */
  __asm__ volatile("csrc sstatus, %0" : : "r"(0x122ull | SSTATUS_FS));
  set_satp(procs[0].satp);
  __asm__ volatile("sfence.vma" : : : "memory");
  resume_user(&procs[0]);
}

int main(void)
{
  /* PMP: entry 0 forbids the page `forbidden` (NAPOT 4 KiB, no permission), entry 1 opens
   * the whole space; lower entries take priority. */
  uint64_t fb = (uint64_t)(uintptr_t)forbidden;
  uint64_t a0 = (fb >> 2) | ((PAGE / 2 - 1) >> 2);
  __asm__ volatile("csrw pmpaddr0, %0" : : "r"(a0));
  __asm__ volatile("csrw pmpaddr1, %0" : : "r"(-1ll));
  __asm__ volatile("csrw pmpcfg0, %0" : : "r"(0x1f18ull));
  uint64_t rd;
  __asm__ volatile("csrr %0, pmpaddr0" : "=r"(rd));
  if (rd != a0) {
    return 1;
  }
  uint64_t deleg = (1u << CAUSE_ILLEGAL) | (1u << CAUSE_LOAD_ACCESS) |
                   (1u << CAUSE_STORE_ACCESS) | (1u << CAUSE_ECALL_U) | (1u << 12) |
                   (1u << CAUSE_LOAD_PAGE) | (1u << CAUSE_STORE_PAGE);
  __asm__ volatile("csrw medeleg, %0" : : "r"(deleg));
  __asm__ volatile("csrw mideleg, zero");
  /* MRET to the kernel in S-mode */
  __asm__ volatile("li t0, 0x1800\n\t"
                   "csrc mstatus, t0\n\t"
                   "li t0, 0x800\n\t"
                   "csrs mstatus, t0\n\t"
                   "csrw mepc, %0\n\t"
                   "mret"
                   :
                   : "r"(kernel_main)
                   : "t0", "memory");
  return 2;
}

/* Trap entry (S-mode, traps from U only): sscratch holds the running process's context. */
__asm__(".section .text\n"
        ".balign 4\n"
        ".globl s_trap_entry\n"
        "s_trap_entry:\n"
        "  csrrw sp, sscratch, sp\n"
        "  sd x1, 8(sp)\n"
        "  sd x3, 24(sp)\n"
        "  sd x4, 32(sp)\n"
        "  sd x5, 40(sp)\n"
        "  sd x6, 48(sp)\n"
        "  sd x7, 56(sp)\n"
        "  sd x8, 64(sp)\n"
        "  sd x9, 72(sp)\n"
        "  sd x10, 80(sp)\n"
        "  sd x11, 88(sp)\n"
        "  sd x12, 96(sp)\n"
        "  sd x13, 104(sp)\n"
        "  sd x14, 112(sp)\n"
        "  sd x15, 120(sp)\n"
        "  sd x16, 128(sp)\n"
        "  sd x17, 136(sp)\n"
        "  sd x18, 144(sp)\n"
        "  sd x19, 152(sp)\n"
        "  sd x20, 160(sp)\n"
        "  sd x21, 168(sp)\n"
        "  sd x22, 176(sp)\n"
        "  sd x23, 184(sp)\n"
        "  sd x24, 192(sp)\n"
        "  sd x25, 200(sp)\n"
        "  sd x26, 208(sp)\n"
        "  sd x27, 216(sp)\n"
        "  sd x28, 224(sp)\n"
        "  sd x29, 232(sp)\n"
        "  sd x30, 240(sp)\n"
        "  sd x31, 248(sp)\n"
        "  csrr t0, sscratch\n"
        "  sd t0, 16(sp)\n"
        "  csrr t0, sepc\n"
        "  sd t0, 256(sp)\n"
        "  .option push\n"
        "  .option norelax\n"
        "  la gp, __global_pointer$\n"
        "  .option pop\n"
        "  mv a0, sp\n"
        "  ld sp, 264(a0)\n"
        "  call kernel_trap\n"
        ".globl resume_user\n"
        "resume_user:\n"
        "  mv sp, a0\n"
        "  csrw sscratch, a0\n"
        "  ld t0, 256(sp)\n"
        "  csrw sepc, t0\n"
        "  ld x1, 8(sp)\n"
        "  ld x3, 24(sp)\n"
        "  ld x4, 32(sp)\n"
        "  ld x5, 40(sp)\n"
        "  ld x6, 48(sp)\n"
        "  ld x7, 56(sp)\n"
        "  ld x8, 64(sp)\n"
        "  ld x9, 72(sp)\n"
        "  ld x10, 80(sp)\n"
        "  ld x11, 88(sp)\n"
        "  ld x12, 96(sp)\n"
        "  ld x13, 104(sp)\n"
        "  ld x14, 112(sp)\n"
        "  ld x15, 120(sp)\n"
        "  ld x16, 128(sp)\n"
        "  ld x17, 136(sp)\n"
        "  ld x18, 144(sp)\n"
        "  ld x19, 152(sp)\n"
        "  ld x20, 160(sp)\n"
        "  ld x21, 168(sp)\n"
        "  ld x22, 176(sp)\n"
        "  ld x23, 184(sp)\n"
        "  ld x24, 192(sp)\n"
        "  ld x25, 200(sp)\n"
        "  ld x26, 208(sp)\n"
        "  ld x27, 216(sp)\n"
        "  ld x28, 224(sp)\n"
        "  ld x29, 232(sp)\n"
        "  ld x30, 240(sp)\n"
        "  ld x31, 248(sp)\n"
        "  ld x2, 16(sp)\n"
        "  sret\n");

/* User program: one 4 KiB page, position independent, a0 = process id at entry. */
__asm__(".section .text.user, \"ax\", @progbits\n"
        ".balign 4096\n"
        ".globl user_entry\n"
        "user_entry:\n"
        "  mv s11, a0\n"
        "  li s0, 0x600000\n"
        "  li s1, 0\n"
        "  li t0, 0\n"
        "1:\n"
        "  slli t1, s11, 8\n"
        "  add t1, t1, t0\n"
        "  slli t2, t0, 3\n"
        "  add t2, t2, s0\n"
        "  sd t1, 0(t2)\n"
        "  add s1, s1, t1\n"
        "  addi t0, t0, 1\n"
        "  li t3, 64\n"
        "  blt t0, t3, 1b\n"
        "  li a7, 1\n"
        "  ecall\n"
        "  li t0, 0\n"
        "  li s2, 0\n"
        "2:\n"
        "  slli t2, t0, 3\n"
        "  add t2, t2, s0\n"
        "  ld t1, 0(t2)\n"
        "  add s2, s2, t1\n"
        "  addi t0, t0, 1\n"
        "  li t3, 64\n"
        "  blt t0, t3, 2b\n"
        "  mv a0, s2\n"
        "  li a7, 2\n"
        "  ecall\n"
        "  li s3, 0x800000\n"
        "  slli t1, s11, 12\n"
        "  ori t1, t1, 0x77\n"
        "  sd t1, 0(s3)\n"
        "  ld t2, 0(s3)\n"
        "  mv a0, t2\n"
        "  li a7, 2\n"
        "  ecall\n"
        "  li a7, 1\n"
        "  ecall\n"
        "  ld t2, 0(s3)\n"
        "  mv a0, t2\n"
        "  li a7, 2\n"
        "  ecall\n"
        "  li s4, 0x900000\n"
        "  li t6, 0\n"
        "  ld t1, 0(s4)\n"
        "  mv a0, t6\n"
        "  li a7, 2\n"
        "  ecall\n"
        "  li t6, 0\n"
        "  sd t1, 0(s4)\n"
        "  mv a0, t6\n"
        "  li a7, 2\n"
        "  ecall\n"
        "  li t6, 0\n"
        "  csrr t1, sstatus\n"
        "  mv a0, t6\n"
        "  li a7, 2\n"
        "  ecall\n"
        "  li t6, 0\n"
        "  li t0, 1\n"
        "  slli t0, t0, 63\n"
        "  jalr ra, 0(t0)\n"
        "  mv a0, t6\n"
        "  li a7, 2\n"
        "  ecall\n"
        /* atomics: shared page and private megapage */
        "  li s5, 0x801000\n"
        "  li s6, 0x600800\n"
        "  addi t3, s5, 8\n"
        "4:\n"
        "  lr.d t1, (t3)\n"
        "  add t1, t1, s11\n"
        "  sc.d t2, t1, (t3)\n"
        "  bnez t2, 4b\n"
        "  li t0, 1\n"
        "  amoadd.d.aqrl t1, t0, (s5)\n"
        "  sd zero, 0(s6)\n"
        "  amoswap.d t2, s11, (s6)\n"
        "  li t0, 0x10\n"
        "  amoor.d.aq t2, t0, (s6)\n"
        "  amoadd.w.rl t2, t0, (s6)\n"
        "  ld t2, 0(s6)\n"
        "  slli t1, t1, 16\n"
        "  or a0, t1, t2\n"
        "  li a7, 2\n"
        "  ecall\n"
        "  li a7, 1\n"
        "  ecall\n"
        "  ld t1, 0(s5)\n"
        "  ld t2, 8(s5)\n"
        "  slli t1, t1, 16\n"
        "  or a0, t1, t2\n"
        "  li a7, 2\n"
        "  ecall\n"
        /* FP: the first instruction traps (FS Off), the kernel loads the state and retries */
        "  fcvt.d.l f1, s11\n"
        "  li t0, 3\n"
        "  fcvt.d.l f2, t0\n"
        "  fmul.d f3, f1, f2\n"
        "  fadd.d f3, f3, f1\n"
        "  addi t0, s11, 2\n"
        "  fcvt.d.l f4, t0\n"
        "  fdiv.d f5, f1, f4\n"
        "  li a7, 1\n"
        "  ecall\n"
        "  fadd.d f3, f3, f2\n"
        "  fmv.x.d a0, f3\n"
        "  li a7, 2\n"
        "  ecall\n"
        "  frflags a0\n"
        "  li a7, 2\n"
        "  ecall\n"
        "  fmv.x.d a0, f5\n"
        "  li a7, 2\n"
        "  ecall\n"
        "  li a7, 3\n"
        "  ecall\n"
        "3:\n"
        "  j 3b\n"
        ".balign 4096\n"
        ".text\n");
