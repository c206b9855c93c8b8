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
    elm_pc_t     epc;       // pc of the trapping or interrupted instruction
    logic        mret;      // an MRET retires
    logic        sret;      // an SRET retires
    logic        fp_dirty;  // a retiring instruction wrote FP state
    logic [4:0]  fflags;    // accrued FP exception flags of the retiring instructions
  } elm_commit_cmd_t;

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
    elm_pc_t         mtvec_base;
    logic            mtvec_vec;   // vectored interrupts
    elm_pc_t         stvec_base;
    logic            stvec_vec;
    elm_pc_t         mepc;
    elm_pc_t         sepc;
  } elm_trap_csr_t;

  // Commit events of one cycle, registered, for the counters. Counts are 0 to CommitWidth.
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
  } elm_commit_events_t;

  // Event selector values of mhpmevent3 to mhpmevent10
  localparam int unsigned EventW = 4;
  typedef enum logic [EventW-1:0] {
    EvNone      = 4'd0,
    EvNoRetire  = 4'd1,
    EvLoads     = 4'd2,
    EvStores    = 4'd3,
    EvBranches  = 4'd4,
    EvException = 4'd5,
    EvInterrupt = 4'd6,
    EvFlush     = 4'd7,
    EvRobEmpty  = 4'd8,
    EvHeadWait  = 4'd9,
    EvRetired   = 4'd10
  } elm_hpm_event_e;

endpackage
