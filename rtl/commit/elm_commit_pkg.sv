// elm_commit_pkg: types shared by the submodules of the commit unit (trap controller, CSR
// file, counters). Not used outside rtl/commit.
package elm_commit_pkg;

  import elm_isa_pkg::*;
  import elm_pkg::*;

  // Interrupt-enable and pending vectors cover causes 0 to 16 (16: platform bus error).
  localparam int unsigned IrqW = 17;
  // Exception causes 0 to 19 (19: hardware error).
  localparam int unsigned ExcW = 20;

  // Side effects of the commit decision of one cycle, applied by the CSR file at the end of
  // that cycle. At most one of trap, mret and sret is set.
  typedef struct packed {
    logic        trap;      // take an exception or interrupt
    logic        irq;       // the trap is an interrupt
    logic        to_s;      // delegated: the trap enters S-mode
    logic [4:0]  cause;     // exception or interrupt code
    logic [63:0] tval;      // trap value (zero for interrupts)
    logic [63:0] epc;       // pc of the trapping or interrupted instruction (or the target
                            // whose fetch faults); dpc on debug entry
    logic        mret;      // an MRET retires
    logic        sret;      // an SRET retires
    logic        fp_dirty;  // a retiring instruction wrote FP state
    logic [4:0]  fflags;    // accrued FP exception flags of the retiring instructions
    logic        dbg_enter; // enter debug mode: dpc = epc, dcsr.cause, dcsr.prv = priv
    elm_dbg_cause_e dbg_cause;
    logic        dret;      // a DRET retires: leave debug mode, priv = dcsr.prv
    logic [MaxTriggers-1:0] trig_hit;  // set hit0 of these triggers (icount: hit, and
                                       // pending cleared: it fired)
    logic        icount_step;  // an instruction retires, traps or enters debug mode itself
    logic [MaxTriggers-1:0] icount_en;  // with icount_step: these icount triggers count it
  } elm_commit_cmd_t;

  // Debug mode state and dcsr control bits (elm_dbg_csrs).
  typedef struct packed {
    logic        dmode;      // in debug mode
    priv_e       prv;        // dcsr.prv
    logic        step;
    logic        stepie;
    logic        stopcount;
    logic        mprven;
    logic        ebreakm;
    logic        ebreaks;
    logic        ebreaku;
    logic [63:0] dpc;        // the whole address (bit 0 zero): it may not fit in PcW bits
  } elm_dbg_state_t;

  // CSR state used by the trap controller for trap, return and interrupt decisions.
  typedef struct packed {
    priv_e           priv;
    logic            mie;         // mstatus.MIE
    logic            sie;         // mstatus.SIE
    logic            tw;
    logic            tsr;
    logic            tvm;
    logic [ExcW-1:0] medeleg;
    logic [IrqW-1:0] mideleg;
    logic [IrqW-1:0] irq_pend;    // mip & mie
    logic            fetch_sv39;  // satp.MODE is Sv39: fetch below M is translated
    logic [63:0]     mtvec_base;  // full width: a target beyond PcW bits faults on fetch
    logic            mtvec_vec;   // vectored interrupts
    logic [63:0]     stvec_base;
    logic            stvec_vec;
    logic [63:0]     mepc;
    logic [63:0]     sepc;
    elm_dbg_state_t  dbg;         // debug mode and dcsr
    elm_trig_cfg_t [MaxTriggers-1:0] trig;  // trigger configuration (unused ones zero)
    logic            trig_m_en;   // action-0 triggers may fire in M: mstatus.MIE or tcontrol.mte
  } elm_trap_csr_t;

  // Commit events of one cycle, registered, for the counters. Counts are 0 to CommitWidth.
  // Interrupt selected by the trap controller (elm_irq_sel): delegated to S (to_s) or taken
  // in M, with its cause code.
  typedef struct packed {
    logic       valid;
    logic       to_s;
    logic [4:0] cause;
  } elm_irq_cand_t;

  typedef struct packed {
    logic [2:0] retired;    // instructions retired
    logic [2:0] loads;      // loads retired
    logic [2:0] stores;     // stores retired
    logic [2:0] branches;   // checkpointed branches and indirect jumps retired
    logic       no_retire;  // cycle without retirement
    logic       exc_taken;  // exception taken
    logic       irq_taken;  // interrupt taken
    logic       flush;      // commit flush of any kind
    logic       rob_empty;  // ROB empty
    logic       head_wait;  // ROB head allocated but not complete
    logic       refetch;    // refetch from the head (memory-ordering replay)
  } elm_commit_events_t;

  // Event selector values of mhpmevent3 to mhpmevent10: 1 to 10 from the commit unit, 11 and
  // up from elm_perf_events_t (their units drive them; zero until a unit does).
  localparam int unsigned EventW = 5;
  typedef enum logic [EventW-1:0] {
    EvNone         = 5'd0,
    EvNoRetire     = 5'd1,
    EvLoads        = 5'd2,
    EvStores       = 5'd3,
    EvBranches     = 5'd4,
    EvException    = 5'd5,
    EvInterrupt    = 5'd6,
    EvFlush        = 5'd7,
    EvRobEmpty     = 5'd8,
    EvHeadWait     = 5'd9,
    EvRetired      = 5'd10,
    EvBrMispredict = 5'd11,
    EvIcMiss       = 5'd12,
    EvDcMiss       = 5'd13,
    EvItlbMiss     = 5'd14,
    EvDtlbMiss     = 5'd15,
    EvL2tlbMiss    = 5'd16,
    EvWalk         = 5'd17,
    EvOrderRefetch = 5'd18,
    EvIqFullStall  = 5'd19,
    EvDcPrefetch   = 5'd20,
    EvRobFullStall = 5'd21,
    EvFqEmpty      = 5'd22
  } elm_hpm_event_e;

  // Highest implemented selector value: a write of a larger value selects no event.
  localparam logic [EventW-1:0] EvLast = EvFqEmpty;

endpackage
