// Sequence step_far of elm_dmi_bfm (included in its module body; uses its DMI and run-control
// tasks), for the program dbg_step_far: single steps of instructions whose next pc is not a
// sign-extended 40-bit value. Expected values from the RISC-V Debug Specification (single
// step: the hart executes one instruction, then enters Debug Mode; a fetch exception at the new
// pc does not occur until the next resume; dpc = the next instruction to execute) and from the
// commit chapter (Targets beyond the pc width: the jump, return or trap is performed, then the
// fetch fault is taken with epc = tval = the whole address, from the privilege then current).
// For each target of SfTarget:
//   jalr    step over jalr ra, 0(a0): cause 4, dpc = target, ra = pc + 4, minstret + 1, mcause,
//           mepc, mtval unchanged; then "fault" below
//   mret    mepc = target, MPP = M: as jalr, and MPP = U, MPIE = 1 (the MRET retired)
//   sret    sepc = target, SPP = S, U, S: dcsr.prv = SPP, SPP = U, SPIE = 1; then "fault"
//   ecall   mtvec = target (direct): cause 4, dpc = target, mcause 11, mepc = the ECALL, mtval
//           0, MPP = M, minstret unchanged; then "fault"
//   dret    step with dpc = target (prv M, U, S): the fetch fault is the stepped instruction's
//           trap: cause 4, dpc = the handler, mcause 1, mepc = mtval = target, MPP = that prv
//   resume  step clear with dpc = target (prv M, U, S): "fault"
// fault: mtvec = the program's spinning handler, step clear, resume; after SfSpin cycles halt:
// cause 3, dpc = the handler, mcause 1, mepc = mtval = target, MPP = the privilege at target.
// A mismatch prints an ERROR line and the cases go on (a dpc that a step left wrong is written
// with the target before "fault"); at the end any mismatch fails the test with the hart left
// halted, else the hart resumes at the program's exit with a1 = 0x600d. A step that never halts
// fails the test at once (wait_status).
// Each stage (the first halt, the reads of the addresses, each case, the exit) is a list of
// operations (sf_ops) that sf_exec runs from one call site, so that every DMI task has one call
// site here: the simulator expands a task at each of its call sites (build time).

localparam int unsigned SfTargetN = 3;
localparam logic [63:0] SfTarget[SfTargetN] = '{
    64'h0000_0100_0000_0000,
    64'h8000_0000_0000_0000,
    64'h0000_0080_8000_0000
};
localparam logic [15:0] SfMstatus = 16'h0300;
localparam logic [15:0] SfMtvec = 16'h0305;
localparam logic [15:0] SfMepc = 16'h0341;
localparam logic [15:0] SfMcause = 16'h0342;
localparam logic [15:0] SfMtval = 16'h0343;
localparam logic [15:0] SfSepc = 16'h0141;
localparam logic [15:0] SfMinstret = 16'h0B02;
localparam logic [15:0] SfDcsr = 16'(CsrDcsr);
localparam logic [15:0] SfDpc = 16'(CsrDpc);
localparam logic [15:0] SfRegRa = RegnoGprFirst + 16'd1;
localparam logic [15:0] SfRegA0 = RegnoGprFirst + 16'd10;
localparam logic [15:0] SfRegA1 = RegnoGprFirst + 16'd11;
localparam logic [15:0] SfRegSite = RegnoGprFirst + 16'd18;  // s2..s7: sites, handler, exit
localparam logic [15:0] SfRegReady = RegnoGprFirst + 16'd27;  // s11
localparam logic [63:0] SfReady = 64'h5eed;
localparam logic [63:0] SfPass = 64'h600d;
localparam logic [63:0] SfTvalMark = 64'h0000_0000_7a11_0000;  // mtval before each case
localparam logic [63:0] SfCauseFetch = 64'd1;  // instruction access fault
localparam logic [63:0] SfCauseEcallM = 64'd11;
localparam logic [63:0] SfSpin = 64'd300;  // cycles the handler runs before the halt
localparam logic [1:0] SfPrvU = 2'd0;
localparam logic [1:0] SfPrvS = 2'd1;
localparam logic [1:0] SfPrvM = 2'd3;
localparam logic [1:0] SfPrvOrder[SfTargetN] = '{SfPrvM, SfPrvU, SfPrvS};  // dret, resume
localparam logic [1:0] SfSppOrder[SfTargetN] = '{SfPrvS, SfPrvU, SfPrvS};  // sret
// mstatus fields (the sequence sets MPP and SPP and clears MIE, SPIE, MPIE and MPRV)
localparam int unsigned SfMie = 3;
localparam int unsigned SfSpie = 5;
localparam int unsigned SfMpie = 7;
localparam int unsigned SfSpp = 8;
localparam int unsigned SfMppLo = 11;
localparam int unsigned SfMprv = 17;
localparam logic [63:0] SfMstatusMask = (64'd1 << SfMie) | (64'd1 << SfSpie) |
    (64'd1 << SfMpie) | (64'd1 << SfSpp) | (64'd3 << SfMppLo) | (64'd1 << SfMprv);
localparam logic [63:0] SfDcsrMask = (64'd1 << DcsrStep) | (64'd3 << DcsrPrvLo);
// addresses published by the program (sf_addr)
localparam int unsigned SfJalr = 0;
localparam int unsigned SfMret = 1;
localparam int unsigned SfSret = 2;
localparam int unsigned SfEcall = 3;
localparam int unsigned SfHandler = 4;
localparam int unsigned SfExit = 5;
localparam int unsigned SfAddrN = 6;
// stages (sf_build, sf_check): the first halt (tried up to SfTries times until the program is
// ready), the reads of its addresses, the cases, the exit (state restored, dpc at the exit)
localparam int unsigned SfCaseJalr = 0;
localparam int unsigned SfCaseMret = 1;
localparam int unsigned SfCaseSret = 2;
localparam int unsigned SfCaseEcall = 3;
localparam int unsigned SfCaseDret = 4;
localparam int unsigned SfCaseResume = 5;
localparam int unsigned SfCaseExit = 6;
localparam int unsigned SfCaseReady = 7;
localparam int unsigned SfCaseInit = 8;
localparam int unsigned SfCaseDone = 9;
localparam string SfCaseName[SfCaseDone] = '{
    "jalr",
    "mret",
    "sret",
    "ecall",
    "dret",
    "resume",
    "exit",
    "first halt",
    "addresses"
};
localparam int unsigned SfTries = 20;
// the registers of a snapshot; snapshots n = 0..2 are sf_rdv[n * SfSnapN + j]
localparam int unsigned SfSnapN = 9;
localparam logic [15:0] SfSnapReg[SfSnapN] = '{
    SfDcsr,
    SfDpc,
    SfMinstret,
    SfMcause,
    SfMepc,
    SfMtval,
    SfMstatus,
    SfRegRa,
    SfSepc
};
localparam int unsigned SnDcsr = 0;
localparam int unsigned SnDpc = 1;
localparam int unsigned SnMinstret = 2;
localparam int unsigned SnMcause = 3;
localparam int unsigned SnMepc = 4;
localparam int unsigned SnMtval = 5;
localparam int unsigned SnMstatus = 6;
localparam int unsigned SnRa = 7;
localparam int unsigned SnSepc = 8;
localparam int unsigned SfSnapBefore = 0;  // before the step (and at the first halt)
localparam int unsigned SfSnapStep = 1;  // at the step's halt
localparam int unsigned SfSnapFault = 2;  // at the halt in the handler after the fault
localparam int unsigned SfRdReady = 3 * SfSnapN;  // s11 at the first halt
localparam int unsigned SfRdAddr = SfRdReady + 1;  // s2..s7, then mtvec and mstatus
localparam int unsigned SfRdMtvec = SfRdAddr + SfAddrN;
localparam int unsigned SfRdMstatus = SfRdMtvec + 1;
localparam int unsigned SfRdN = SfRdMstatus + 1;

typedef enum logic [3:0] {
  SfOpWr,          // write regno = val
  SfOpRdChk,       // read regno: it must be val
  SfOpRd,          // read regno into sf_rdv[val]
  SfOpRmw,         // regno = (regno & ~mask) | (val & mask)
  SfOpFix,         // write regno = val when it reads otherwise
  SfOpResume,      // resumereq, resumeack
  SfOpWaitHalted,  // allhalted
  SfOpHalt,        // haltreq, allhalted
  SfOpWait         // val cycles
} sf_op_e;

typedef struct packed {
  sf_op_e      op;
  logic [15:0] regno;
  logic [63:0] mask;
  logic [63:0] val;
} sf_op_t;

sf_op_t sf_ops[$];
logic [63:0] sf_rdv[SfRdN];
logic [63:0] sf_addr[SfAddrN];
logic [63:0] sf_mtvec0, sf_mstatus0;
int unsigned sf_bad;
string sf_name;

function automatic void sf_push(input sf_op_e op, input logic [15:0] regno, input logic [63:0] mask,
                                input logic [63:0] val);
  sf_ops.push_back('{op: op, regno: regno, mask: mask, val: val});
endfunction

// write and read back (mepc, sepc, mtvec and dpc must hold the 64 bits)
function automatic void sf_wrchk(input logic [15:0] regno, input logic [63:0] val);
  sf_push(SfOpWr, regno, '0, val);
  sf_push(SfOpRdChk, regno, '0, val);
endfunction

function automatic void sf_snap(input int unsigned n);
  for (int unsigned j = 0; j < SfSnapN; j++) begin
    sf_push(SfOpRd, SfSnapReg[j], '0, 64'(n * SfSnapN + j));
  end
endfunction

// register j of snapshot n
function automatic logic [63:0] sf_sv(input int unsigned n, input int unsigned j);
  return sf_rdv[n*SfSnapN+j];
endfunction

function automatic logic [63:0] sf_mst(input logic [1:0] mpp, input logic spp);
  return (64'(mpp) << SfMppLo) | (64'(spp) << SfSpp);
endfunction

function automatic logic [63:0] sf_dcsr(input logic step, input logic [1:0] prv);
  return (64'(step) << DcsrStep) | (64'(prv) << DcsrPrvLo);
endfunction

function automatic void sf_expect(input string what, input logic [63:0] got,
                                  input logic [63:0] exp);
  if (got !== exp) begin
    $display("ERROR elm_dmi_bfm: step_far %s: %s 0x%016h, expected 0x%016h", sf_name, what, got,
             exp);
    sf_bad++;
  end
endfunction

function automatic void sf_print(input string at, input int unsigned n);
  logic [63:0] dcsr;
  dcsr = sf_sv(n, SnDcsr);
  $display("DBG step_far %s %s: cause %0d prv %0d dpc 0x%016h minstret %0d mcause %0d", sf_name,
           at, dcsr[8:6], dcsr[1:0], sf_sv(n, SnDpc), sf_sv(n, SnMinstret), sf_sv(n, SnMcause));
  $display("DBG step_far %s %s: mepc 0x%016h mtval 0x%016h mstatus 0x%016h ra 0x%016h", sf_name,
           at, sf_sv(n, SnMepc), sf_sv(n, SnMtval), sf_sv(n, SnMstatus), sf_sv(n, SnRa));
endfunction

// trap CSRs to known values, mtvec, dpc and dcsr before a resume
function automatic void sf_arm(input logic [63:0] mepc, input logic [63:0] mtvec,
                               input logic [63:0] dpc, input logic step, input logic [1:0] prv);
  sf_push(SfOpWr, SfMcause, '0, 64'd0);
  sf_wrchk(SfMepc, mepc);
  sf_push(SfOpWr, SfMtval, '0, SfTvalMark);
  sf_wrchk(SfMtvec, mtvec);
  sf_wrchk(SfDpc, dpc);
  sf_push(SfOpRmw, SfDcsr, SfDcsrMask, sf_dcsr(step, prv));
endfunction

// the step: snapshots before and at its halt
function automatic void sf_step();
  sf_snap(SfSnapBefore);
  sf_push(SfOpResume, '0, '0, '0);
  sf_push(SfOpWaitHalted, '0, '0, '0);
  sf_snap(SfSnapStep);
endfunction

// resume with step clear at dpc = target in privilege prv, mtvec = the handler; halt there
function automatic void sf_fault(input logic [63:0] target, input logic [1:0] prv);
  sf_push(SfOpFix, SfDpc, '0, target);
  sf_push(SfOpRmw, SfMstatus, SfMstatusMask, sf_mst((prv == SfPrvU) ? SfPrvM : SfPrvU, 1'b0));
  sf_push(SfOpWr, SfMcause, '0, 64'd0);
  sf_push(SfOpWr, SfMepc, '0, 64'd0);
  sf_push(SfOpWr, SfMtval, '0, SfTvalMark);
  sf_wrchk(SfMtvec, sf_addr[SfHandler]);
  sf_push(SfOpRmw, SfDcsr, SfDcsrMask, sf_dcsr(1'b0, prv));
  sf_push(SfOpResume, '0, '0, '0);
  sf_push(SfOpWait, '0, '0, SfSpin);
  sf_push(SfOpHalt, '0, '0, '0);
  sf_snap(SfSnapFault);
  sf_push(SfOpWr, SfMtvec, '0, sf_mtvec0);
endfunction

// the operations of stage c with target k (try k of the first halt)
function automatic void sf_build(input int unsigned c, input int unsigned k);
  logic [63:0] t;
  logic [1:0] prv, other;
  t = SfTarget[k%SfTargetN];
  prv = SfPrvOrder[k%SfTargetN];
  other = (prv == SfPrvU) ? SfPrvM : SfPrvU;
  sf_ops.delete();
  case (c)
    SfCaseReady: begin
      if (k != 0) begin
        sf_push(SfOpResume, '0, '0, '0);
        sf_push(SfOpWait, '0, '0, 64'd2000);
      end
      sf_push(SfOpHalt, '0, '0, '0);
      sf_snap(SfSnapBefore);
      sf_push(SfOpRd, SfRegReady, '0, 64'(SfRdReady));
    end
    SfCaseInit: begin
      for (int unsigned i = 0; i < SfAddrN; i++) begin
        sf_push(SfOpRd, SfRegSite + 16'(i), '0, 64'(SfRdAddr + i));
      end
      sf_push(SfOpRd, SfMtvec, '0, 64'(SfRdMtvec));
      sf_push(SfOpRd, SfMstatus, '0, 64'(SfRdMstatus));
    end
    SfCaseJalr: begin
      sf_wrchk(SfRegA0, t);
      sf_push(SfOpWr, SfRegRa, '0, 64'd0);
      sf_push(SfOpRmw, SfMstatus, SfMstatusMask, sf_mst(SfPrvU, 1'b0));
      sf_arm(64'd0, sf_mtvec0, sf_addr[SfJalr], 1'b1, SfPrvM);
      sf_step();
      sf_fault(t, SfPrvM);
    end
    SfCaseMret: begin
      sf_push(SfOpRmw, SfMstatus, SfMstatusMask, sf_mst(SfPrvM, 1'b0));
      sf_arm(t, sf_mtvec0, sf_addr[SfMret], 1'b1, SfPrvM);
      sf_step();
      sf_fault(t, SfPrvM);
    end
    SfCaseSret: begin
      sf_push(SfOpRmw, SfMstatus, SfMstatusMask, sf_mst(SfPrvU, SfSppOrder[k][0]));
      sf_wrchk(SfSepc, t);
      sf_arm(64'd0, sf_mtvec0, sf_addr[SfSret], 1'b1, SfPrvM);
      sf_step();
      sf_fault(t, SfSppOrder[k]);
    end
    SfCaseEcall: begin
      sf_push(SfOpRmw, SfMstatus, SfMstatusMask, sf_mst(SfPrvU, 1'b0));
      sf_arm(64'd0, t, sf_addr[SfEcall], 1'b1, SfPrvM);
      sf_step();
      sf_fault(t, SfPrvM);
    end
    SfCaseDret: begin
      sf_push(SfOpRmw, SfMstatus, SfMstatusMask, sf_mst(other, 1'b0));
      sf_arm(64'd0, sf_addr[SfHandler], t, 1'b1, prv);
      sf_step();
      sf_push(SfOpWr, SfMtvec, '0, sf_mtvec0);
    end
    SfCaseResume: begin
      sf_wrchk(SfDpc, t);
      sf_fault(t, prv);
    end
    default: begin  // exit
      sf_push(SfOpWr, SfMtvec, '0, sf_mtvec0);
      sf_push(SfOpWr, SfMstatus, '0, sf_mstatus0);
      sf_push(SfOpWr, SfMcause, '0, 64'd0);
      sf_push(SfOpWr, SfMepc, '0, 64'd0);
      sf_push(SfOpWr, SfMtval, '0, 64'd0);
      sf_push(SfOpRmw, SfDcsr, SfDcsrMask, sf_dcsr(1'b0, SfPrvM));
      sf_push(SfOpWr, SfDpc, '0, sf_addr[SfExit]);
      sf_push(SfOpWr, SfRegA1, '0, SfPass);
      if (sf_bad == 0) sf_push(SfOpResume, '0, '0, '0);
    end
  endcase
endfunction

task automatic sf_exec();
  logic [63:0] v;
  sf_op_t o;
  bit do_wr;
  for (int i = 0; i < sf_ops.size(); i++) begin
    o = sf_ops[i];
    v = o.val;
    if (o.op inside {SfOpRd, SfOpRdChk, SfOpRmw, SfOpFix}) read_reg(o.regno, v);
    if (o.op == SfOpRd) sf_rdv[o.val[5:0]] = v;
    if (o.op == SfOpRdChk) sf_expect($sformatf("regno 0x%04h read back", o.regno), v, o.val);
    do_wr = (o.op inside {SfOpWr, SfOpRmw}) || (o.op == SfOpFix && v != o.val);
    if (o.op == SfOpRmw) v = (v & ~o.mask) | (o.val & o.mask);
    else v = o.val;
    if (do_wr) write_reg(o.regno, v);
    if (o.op == SfOpResume) resume();
    if (o.op == SfOpWaitHalted) wait_status(9, "allhalted after a step");
    if (o.op == SfOpHalt) halt();
    if (o.op == SfOpWait) wait_cycles(int'(o.val));
  end
endtask

// the checks every step halt shares
function automatic void sf_check_step(input logic [1:0] prv, input logic [63:0] dpc,
                                      input logic [63:0] retired, input logic [63:0] mcause,
                                      input logic [63:0] mepc, input logic [63:0] mtval);
  logic [63:0] dcsr;
  dcsr = sf_sv(SfSnapStep, SnDcsr);
  sf_print("step", SfSnapStep);
  sf_expect("dcsr.cause", 64'(dcsr[8:6]), 64'(DbgCauseStep));
  sf_expect("dcsr.prv", 64'(dcsr[1:0]), 64'(prv));
  sf_expect("dpc", sf_sv(SfSnapStep, SnDpc), dpc);
  sf_expect("minstret", sf_sv(SfSnapStep, SnMinstret), sf_sv(SfSnapBefore, SnMinstret) + retired);
  sf_expect("mcause", sf_sv(SfSnapStep, SnMcause), mcause);
  sf_expect("mepc", sf_sv(SfSnapStep, SnMepc), mepc);
  sf_expect("mtval", sf_sv(SfSnapStep, SnMtval), mtval);
endfunction

function automatic void sf_check_fault(input logic [63:0] target, input logic [1:0] prv);
  logic [63:0] dcsr, mst;
  dcsr = sf_sv(SfSnapFault, SnDcsr);
  mst = sf_sv(SfSnapFault, SnMstatus);
  sf_print("fault", SfSnapFault);
  sf_expect("dcsr.cause after the fault", 64'(dcsr[8:6]), 64'(DbgCauseHaltreq));
  sf_expect("dcsr.prv in the handler", 64'(dcsr[1:0]), 64'(SfPrvM));
  sf_expect("dpc in the handler", sf_sv(SfSnapFault, SnDpc), sf_addr[SfHandler]);
  sf_expect("mcause of the fault", sf_sv(SfSnapFault, SnMcause), SfCauseFetch);
  sf_expect("mepc of the fault", sf_sv(SfSnapFault, SnMepc), target);
  sf_expect("mtval of the fault", sf_sv(SfSnapFault, SnMtval), target);
  sf_expect("mstatus.MPP of the fault", 64'(mst[SfMppLo+:2]), 64'(prv));
endfunction

function automatic void sf_check(input int unsigned c, input int unsigned k);
  logic [63:0] t, mst, dcsr;
  logic [1:0] prv;
  t = SfTarget[k%SfTargetN];
  prv = SfPrvOrder[k%SfTargetN];
  mst = sf_sv(SfSnapStep, SnMstatus);
  case (c)
    SfCaseReady: begin
      dcsr = sf_sv(SfSnapBefore, SnDcsr);
      $display("DBG step_far first halt %0d: dpc 0x%016h cause %0d s11 0x%016h", k, sf_sv(
               SfSnapBefore, SnDpc), dcsr[8:6], sf_rdv[SfRdReady]);
      sf_expect("dcsr.cause at the halt", 64'(dcsr[8:6]), 64'(DbgCauseHaltreq));
    end
    SfCaseInit: begin
      for (int unsigned i = 0; i < SfAddrN; i++) sf_addr[i] = sf_rdv[SfRdAddr+i];
      sf_mtvec0 = sf_rdv[SfRdMtvec];
      sf_mstatus0 = sf_rdv[SfRdMstatus];
      $display("DBG step_far sites jalr 0x%016h mret 0x%016h sret 0x%016h ecall 0x%016h",
               sf_addr[SfJalr], sf_addr[SfMret], sf_addr[SfSret], sf_addr[SfEcall]);
      $display("DBG step_far handler 0x%016h exit 0x%016h mtvec 0x%016h", sf_addr[SfHandler],
               sf_addr[SfExit], sf_mtvec0);
    end
    SfCaseJalr: begin
      sf_check_step(SfPrvM, t, 64'd1, 64'd0, 64'd0, SfTvalMark);
      sf_expect("ra", sf_sv(SfSnapStep, SnRa), sf_addr[SfJalr] + 64'd4);
      sf_expect("mstatus.MPP", 64'(mst[SfMppLo+:2]), 64'(SfPrvU));
      sf_check_fault(t, SfPrvM);
    end
    SfCaseMret: begin
      sf_check_step(SfPrvM, t, 64'd1, 64'd0, t, SfTvalMark);
      sf_expect("mstatus.MPP", 64'(mst[SfMppLo+:2]), 64'(SfPrvU));
      sf_expect("mstatus.MPIE", 64'(mst[SfMpie]), 64'd1);
      sf_check_fault(t, SfPrvM);
    end
    SfCaseSret: begin
      sf_check_step(SfSppOrder[k], t, 64'd1, 64'd0, 64'd0, SfTvalMark);
      sf_expect("sepc", sf_sv(SfSnapStep, SnSepc), t);
      sf_expect("mstatus.SPP", 64'(mst[SfSpp]), 64'd0);
      sf_expect("mstatus.SPIE", 64'(mst[SfSpie]), 64'd1);
      sf_check_fault(t, SfSppOrder[k]);
    end
    SfCaseEcall: begin
      sf_check_step(SfPrvM, t, 64'd0, SfCauseEcallM, sf_addr[SfEcall], 64'd0);
      sf_expect("mstatus.MPP", 64'(mst[SfMppLo+:2]), 64'(SfPrvM));
      sf_check_fault(t, SfPrvM);
    end
    SfCaseDret: begin
      sf_check_step(SfPrvM, sf_addr[SfHandler], 64'd0, SfCauseFetch, t, t);
      sf_expect("mstatus.MPP", 64'(mst[SfMppLo+:2]), 64'(prv));
    end
    SfCaseResume: sf_check_fault(t, prv);
    default: ;
  endcase
endfunction

task automatic seq_step_far(input int at);
  int unsigned c, k;
  sf_bad = 0;
  wait_cycles(at);
  c = SfCaseReady;
  k = 0;
  while (c != SfCaseDone) begin
    sf_name = $sformatf("%s %0d", SfCaseName[c], k);
    sf_build(c, k);
    sf_exec();
    sf_check(c, k);
    k++;
    if (c == SfCaseReady) begin
      if (sf_rdv[SfRdReady] == SfReady) begin
        c = SfCaseInit;
        k = 0;
      end else if (k == SfTries) begin
        fail("step_far: the program never set s11 = 0x5eed");
        c = SfCaseDone;
      end
    end else if (c == SfCaseInit) begin
      c = SfCaseJalr;
      k = 0;
    end else if (c == SfCaseExit) begin
      c = SfCaseDone;
    end else if (k == SfTargetN) begin
      c++;
      k = 0;
    end
  end
  $display("DBG step_far %0d cases, %0d mismatches", SfCaseExit * SfTargetN, sf_bad);
  if (sf_bad != 0) fail($sformatf("step_far: %0d mismatches (ERROR lines above)", sf_bad));
endtask
