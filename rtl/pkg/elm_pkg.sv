// elm_pkg: shared definitions of the Elmwood core.
// Holds the one configuration struct elm_cfg_t with its two shipped constants, the physical
// memory attribute (PMA) regions, the maximum widths that size every shared struct, and the
// packed structs that pass between units (fetch, decode, rename, issue, execute, commit, memory,
// bus and error reporting). Struct fields are sized for the largest configuration; a smaller
// configuration uses the low part of each index and leaves the upper bits zero. Every unit
// checks at elaboration that its configuration fits these widths (elm_cfg_check).
package elm_pkg;

  import elm_isa_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Architectural and maximum widths
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned PcW = 40;  // Sv39 virtual address plus one sign bit
  localparam int unsigned PaddrW = 56;  // physical address width of Sv39
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineOffW = 6;
  localparam int unsigned FetchBytes = 16;  // one fetch packet, 8 parcels
  localparam int unsigned FetchParcels = 8;
  localparam int unsigned RowBytes = 16;  // D-cache bank row, AXI beat
  localparam int unsigned BeatsPerLine = 4;
  localparam int unsigned PageOffW = 12;

  localparam int unsigned MaxWidth = 4;  // decode, rename, dispatch and commit width
  localparam int unsigned MaxRobEntries = 128;
  localparam int unsigned RobIdxW = 7;  // entry index; elm_rob_idx_t adds a wrap bit
  localparam int unsigned MaxPhysRegs = 128;
  localparam int unsigned PregW = 7;
  localparam int unsigned MaxCheckpoints = 8;
  localparam int unsigned CkptW = 3;
  localparam int unsigned MaxLdqEntries = 32;
  localparam int unsigned LdqIdxW = 5;
  localparam int unsigned MaxStqEntries = 32;
  localparam int unsigned StqIdxW = 5;
  localparam int unsigned MaxResumeBuf = 4;
  localparam int unsigned RbIdxW = 2;
  localparam int unsigned MaxMshrs = 8;
  localparam int unsigned MaxPmaRegions = 4;
  localparam int unsigned GhistW = 12;
  // Execution units present in this release (misa reports F, D and A with them). Both are
  // built; a constant at 0 makes its instructions illegal and removes them from misa.
  localparam bit FpuPresent = 1'b1;
  localparam bit AmoPresent = 1'b1;
  // Load-speculation shadow: cycles (mask bits per address pipe) from a load's M0 wakeup to
  // its registered M2 cancel
  localparam int unsigned LdShadow = 3;
  // Width of the issue-queue free counts (entries per queue below 2**IqCntW)
  localparam int unsigned IqCntW = 6;
  localparam int unsigned RasPtrW = 4;  // up to 16 return-stack entries
  localparam int unsigned MaxTriggers = 4;  // Sdtrig triggers of the largest configuration

  // AXI4 master: 128-bit data, 56-bit address, 4-bit ID (the Management configuration uses
  // IDs 0 to 3 only).
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned AxiAddrW = PaddrW;
  localparam int unsigned AxiDataW = 128;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned MaxAxiIds = 16;

  // ---------------------------------------------------------------------------------------------
  // Physical memory attributes
  // ---------------------------------------------------------------------------------------------
  // A region is naturally aligned: an address matches when (addr & ~mask) == base.
  typedef struct packed {
    logic              valid;      // region in use
    logic [PaddrW-1:0] base;       // first byte, aligned to mask + 1
    logic [PaddrW-1:0] mask;       // size minus one, of the form 2^n - 1
    logic              device;     // non-cacheable, side effects, accessed at the ROB head
    logic              cacheable;  // may be held in the L1 caches
    logic              exec;       // instruction fetch allowed
    logic              amo;        // LR/SC and AMOs allowed
    logic              read;       // loads allowed
    logic              write;      // stores allowed
  } elm_pma_region_t;

  typedef struct packed {
    logic hit;        // some region matched; no match is an access fault
    logic device;
    logic cacheable;
    logic exec;
    logic amo;
    logic read;
    logic write;
  } elm_pma_attr_t;

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  // Conditional-branch direction predictor of the front end
  typedef enum logic [0:0] {
    BpGshare = 1'b0,  // gshare of two-bit counters (GshareCounters)
    BpTage   = 1'b1   // TAGE-class: bimodal base and tagged components (sizes in elm_tage_pkg)
  } elm_bp_kind_e;

  typedef struct packed {
    // Width of the machine
    int unsigned DecodeWidth;        // instructions decoded, renamed and dispatched per cycle
    int unsigned CommitWidth;        // instructions retired per cycle
    // Out-of-order window
    int unsigned RobEntries;
    int unsigned IntPhysRegs;
    int unsigned FpPhysRegs;
    int unsigned Checkpoints;
    int unsigned IntIqEntries;
    int unsigned MemIqEntries;
    int unsigned FpIqEntries;
    int unsigned NumAlu;             // ALU0 resolves branches; with one ALU it also multiplies
    int unsigned NumAddrPipes;       // load/store address pipes
    int unsigned LdqEntries;
    int unsigned StqEntries;
    int unsigned SsitEntries;        // store-set identifier table
    int unsigned LfstEntries;        // last fetched store table
    // Front end
    int unsigned FetchQueueEntries;  // 16-byte packets
    int unsigned ResumeBufEntries;
    elm_bp_kind_e BranchPredictor;   // direction predictor
    int unsigned GshareCounters;     // two-bit counters, FetchParcels per row
    int unsigned BtbEntries;
    int unsigned BtbWays;
    int unsigned RasEntries;
    // L1 caches
    int unsigned IcacheBytes;
    int unsigned IcacheWays;
    int unsigned IcacheMisses;       // outstanding I-cache refills (one usable by prefetch)
    int unsigned DcacheBytes;
    int unsigned DcacheWays;
    int unsigned DcacheMshrs;
    int unsigned WbBufEntries;
    // Translation and protection
    int unsigned ItlbEntries;
    int unsigned DtlbEntries;
    int unsigned L2TlbEntries;
    int unsigned L2TlbWays;
    int unsigned WalkCacheEntries;
    int unsigned NumWalkers;
    int unsigned PmpRegions;
    // Bus and safety
    int unsigned AxiIds;
    int unsigned ErrRecords;
    // Debug
    int unsigned DebugTriggers;      // Sdtrig triggers (tselect range)
    // Identification and memory map
    logic [63:0] MvendorId;
    logic [63:0] MarchId;
    logic [63:0] MimpId;
    elm_pma_region_t [MaxPmaRegions-1:0] Pma;
    // Sdtrig tcontrol (mte, mpte): action-0 triggers do not fire in M-mode while mte is 0;
    // 0: the specification's alternative, no tcontrol and the mstatus.MIE rule
    logic Tcontrol;
  } elm_cfg_t;

  // Shared memory map of both configurations: main memory from 0x8000_0000 (2 GiB), device
  // space below it; everything else is an access fault.
  localparam elm_pma_region_t PmaMainMemory = '{
      valid: 1'b1,
      base: 56'h0000_0000_8000_0000,
      mask: 56'h0000_0000_7FFF_FFFF,
      device: 1'b0,
      cacheable: 1'b1,
      exec: 1'b1,
      amo: 1'b1,
      read: 1'b1,
      write: 1'b1
  };
  localparam elm_pma_region_t PmaDevice = '{
      valid: 1'b1,
      base: 56'h0000_0000_0000_0000,
      mask: 56'h0000_0000_7FFF_FFFF,
      device: 1'b1,
      cacheable: 1'b0,
      exec: 1'b0,
      amo: 1'b0,
      read: 1'b1,
      write: 1'b1
  };
  localparam elm_pma_region_t PmaUnused = '0;

  // A configuration with another direction predictor, all else equal.
  function automatic elm_cfg_t elm_cfg_with_bp(elm_cfg_t cfg, elm_bp_kind_e kind);
    elm_cfg_t c;
    c = cfg;
    c.BranchPredictor = kind;
    return c;
  endfunction

  localparam elm_cfg_t ElmCfgApplication = '{
      DecodeWidth: 4,
      CommitWidth: 4,
      RobEntries: 96,
      IntPhysRegs: 128,
      FpPhysRegs: 128,
      Checkpoints: 8,
      IntIqEntries: 24,
      MemIqEntries: 24,
      FpIqEntries: 16,
      NumAlu: 2,
      NumAddrPipes: 2,
      LdqEntries: 32,
      StqEntries: 24,
      SsitEntries: 1024,
      LfstEntries: 64,
      FetchQueueEntries: 8,
      ResumeBufEntries: 4,
      BranchPredictor: BpGshare,
      GshareCounters: 4096,
      BtbEntries: 512,
      BtbWays: 4,
      RasEntries: 16,
      IcacheBytes: 32768,
      IcacheWays: 4,
      IcacheMisses: 2,
      DcacheBytes: 32768,
      DcacheWays: 8,
      DcacheMshrs: 8,
      WbBufEntries: 4,
      ItlbEntries: 16,
      DtlbEntries: 32,
      L2TlbEntries: 1024,
      L2TlbWays: 4,
      WalkCacheEntries: 16,
      NumWalkers: 2,
      PmpRegions: 16,
      AxiIds: 16,
      ErrRecords: 8,
      DebugTriggers: 4,
      MvendorId: 64'd0,
      MarchId: 64'd0,
      MimpId: 64'h0000_0000_0001_0000,
      Pma: '{PmaUnused, PmaUnused, PmaDevice, PmaMainMemory},
      Tcontrol: 1'b0
  };

  localparam elm_cfg_t ElmCfgManagement = '{
      DecodeWidth: 2,
      CommitWidth: 2,
      RobEntries: 32,
      IntPhysRegs: 48,
      FpPhysRegs: 40,
      Checkpoints: 4,
      IntIqEntries: 8,
      MemIqEntries: 8,
      FpIqEntries: 8,
      NumAlu: 1,
      NumAddrPipes: 1,
      LdqEntries: 8,
      StqEntries: 8,
      SsitEntries: 256,
      LfstEntries: 16,
      FetchQueueEntries: 4,
      ResumeBufEntries: 2,
      BranchPredictor: BpGshare,
      GshareCounters: 1024,
      BtbEntries: 128,
      BtbWays: 4,
      RasEntries: 8,
      IcacheBytes: 8192,
      IcacheWays: 2,
      IcacheMisses: 2,
      DcacheBytes: 8192,
      DcacheWays: 2,
      DcacheMshrs: 2,
      WbBufEntries: 2,
      ItlbEntries: 4,
      DtlbEntries: 8,
      L2TlbEntries: 64,
      L2TlbWays: 4,
      WalkCacheEntries: 16,
      NumWalkers: 1,
      PmpRegions: 16,
      AxiIds: 4,
      ErrRecords: 8,
      DebugTriggers: 2,
      MvendorId: 64'd0,
      MarchId: 64'd0,
      MimpId: 64'h0000_0000_0001_0001,
      Pma: '{PmaUnused, PmaUnused, PmaDevice, PmaMainMemory},
      Tcontrol: 1'b0
  };

  // Application sizes with the TAGE-class predictor instead of gshare (next release; built and
  // tested beside the two shipped configurations).
  localparam elm_cfg_t ElmCfgApplicationTage = elm_cfg_with_bp(ElmCfgApplication, BpTage);


  // Number of integer register-file write ports, one per result bus: each ALU port (the
  // multiplier and divider share ALU1's, or ALU0's with one ALU) and each load pipe.
  function automatic int unsigned elm_int_wb_ports(elm_cfg_t cfg);
    return cfg.NumAlu + cfg.NumAddrPipes;
  endfunction

  // Number of ROB completion ports: one per ALU port, one per address pipe and one for the
  // load-store unit's own completions (store data arrival, device accesses, replays).
  function automatic int unsigned elm_complete_ports(elm_cfg_t cfg);
    return cfg.NumAlu + cfg.NumAddrPipes + 1;
  endfunction

  // True when a configuration fits the shared struct widths; each top-level unit checks it.
  function automatic bit elm_cfg_fits(elm_cfg_t cfg);
    return (cfg.DecodeWidth >= 1) && (cfg.DecodeWidth <= MaxWidth) &&
        (cfg.CommitWidth >= 1) && (cfg.CommitWidth <= MaxWidth) &&
        (cfg.RobEntries >= 8) && (cfg.RobEntries <= MaxRobEntries) &&
        (cfg.IntPhysRegs > 32 + cfg.DecodeWidth) && (cfg.IntPhysRegs <= MaxPhysRegs) &&
        (cfg.FpPhysRegs > 32 + cfg.DecodeWidth) && (cfg.FpPhysRegs <= MaxPhysRegs) &&
        (cfg.Checkpoints >= 2) && (cfg.Checkpoints <= MaxCheckpoints) &&
        (cfg.NumAlu >= 1) && (cfg.NumAlu <= 2) &&
        (cfg.NumAddrPipes >= 1) && (cfg.NumAddrPipes <= 2) &&
        (cfg.LdqEntries >= 2) && (cfg.LdqEntries <= MaxLdqEntries) &&
        (cfg.StqEntries >= 2) && (cfg.StqEntries <= MaxStqEntries) &&
        (cfg.ResumeBufEntries >= 1) && (cfg.ResumeBufEntries <= MaxResumeBuf) &&
        (cfg.RasEntries >= 2) && (cfg.RasEntries <= (1 << RasPtrW)) &&
        (cfg.DcacheMshrs >= 1) && (cfg.DcacheMshrs <= MaxMshrs) &&
        (cfg.AxiIds >= 4) && (cfg.AxiIds <= MaxAxiIds) &&
        (cfg.DebugTriggers <= MaxTriggers) &&
        (cfg.DcacheBytes / cfg.DcacheWays == 4096);
  endfunction

  // PMA lookup of a physical address; the first matching region wins.
  function automatic elm_pma_attr_t elm_pma_lookup(elm_cfg_t cfg, logic [PaddrW-1:0] paddr);
    elm_pma_attr_t attr;
    attr = '0;
    for (int i = MaxPmaRegions - 1; i >= 0; i--) begin
      if (cfg.Pma[i].valid && ((paddr & ~cfg.Pma[i].mask) == cfg.Pma[i].base)) begin
        attr.hit = 1'b1;
        attr.device = cfg.Pma[i].device;
        attr.cacheable = cfg.Pma[i].cacheable;
        attr.exec = cfg.Pma[i].exec;
        attr.amo = cfg.Pma[i].amo;
        attr.read = cfg.Pma[i].read;
        attr.write = cfg.Pma[i].write;
      end
    end
    return attr;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Common index types and helpers
  // ---------------------------------------------------------------------------------------------
  typedef logic [RobIdxW:0] elm_rob_idx_t;  // [RobIdxW] is the wrap bit
  typedef logic [LdqIdxW:0] elm_ldq_idx_t;  // [LdqIdxW] is the wrap bit
  typedef logic [StqIdxW:0] elm_stq_idx_t;  // [StqIdxW] is the wrap bit
  typedef logic [PregW-1:0] elm_preg_t;
  typedef logic [CkptW-1:0] elm_ckpt_t;
  typedef logic [MaxCheckpoints-1:0] elm_br_mask_t;
  typedef logic [PcW-1:0] elm_pc_t;

  // Age compare of two wrap-bit indices of the same circular queue: a is older than b.
  function automatic logic elm_rob_older(elm_rob_idx_t a, elm_rob_idx_t b);
    if (a[RobIdxW] == b[RobIdxW]) begin
      return a[RobIdxW-1:0] < b[RobIdxW-1:0];
    end
    return a[RobIdxW-1:0] > b[RobIdxW-1:0];
  endfunction

  // A program counter held in PcW bits, sign-extended to XLEN.
  function automatic logic [XLEN-1:0] elm_pc_sext(elm_pc_t pc);
    return {{(XLEN - PcW) {pc[PcW-1]}}, pc};
  endfunction

  // True when a 64-bit address is representable as a PcW-bit sign-extended value.
  function automatic logic elm_pc_fits(logic [XLEN-1:0] addr);
    return (addr[XLEN-1:PcW-1] == '0) || (addr[XLEN-1:PcW-1] == '1);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Front end
  // ---------------------------------------------------------------------------------------------
  // Control-flow class of an instruction, from predecode or decode.
  typedef enum logic [2:0] {
    CfNone    = 3'd0,  // not a control-flow instruction
    CfBranch  = 3'd1,  // conditional branch
    CfJal     = 3'd2,  // direct jump without link
    CfCall    = 3'd3,  // direct jump with link to x1 or x5
    CfJalr    = 3'd4,  // indirect jump, neither call nor return
    CfCallInd = 3'd5,  // indirect jump with link to x1 or x5
    CfRet     = 3'd6   // JALR x0, 0(x1 or x5)
  } elm_cf_e;

  // Predecode of one 16-bit parcel, assuming an instruction starts there. Written at refill
  // and stored with the line; a 32-bit instruction in the last parcel of a line has cf CfNone
  // (its upper half is in the next line) and the front end recomputes it.
  typedef struct packed {
    logic    is32;     // parcel[1:0] == 2'b11
    elm_cf_e cf;
  } elm_pdc_t;

  function automatic logic elm_is_link(logic [4:0] r);
    return (r == 5'd1) || (r == 5'd5);
  endfunction

  // Predecode of the instruction starting at bits[15:0] (bits[31:16] is the next parcel).
  function automatic elm_pdc_t elm_predecode(logic [31:0] bits);
    elm_pdc_t p;
    logic [4:0] rd;
    logic [4:0] rs1;
    p.is32 = (bits[1:0] == NotRvc);
    p.cf = CfNone;
    rd = bits[11:7];
    rs1 = bits[19:15];
    if (p.is32) begin
      if (bits[6:0] == OpcBranch) begin
        p.cf = CfBranch;
      end else if (bits[6:0] == OpcJal) begin
        p.cf = elm_is_link(rd) ? CfCall : CfJal;
      end else if ((bits[6:0] == OpcJalr) && (bits[14:12] == 3'b000)) begin
        if (elm_is_link(rd)) begin
          p.cf = CfCallInd;
        end else if ((rd == RegZero) && elm_is_link(rs1)) begin
          p.cf = CfRet;
        end else begin
          p.cf = CfJalr;
        end
      end
    end else if (bits[1:0] == RvcQ1) begin
      // C.J (101), C.BEQZ (110), C.BNEZ (111); C.JAL is RV32 only
      if (bits[15:13] == 3'b101) begin
        p.cf = CfJal;
      end else if (bits[15:14] == 2'b11) begin
        p.cf = CfBranch;
      end
    end else if ((bits[1:0] == RvcQ2) && (bits[15:13] == 3'b100) && (bits[6:2] == 5'd0) &&
                 (bits[11:7] != 5'd0)) begin
      // C.JR (bit 12 = 0) and C.JALR (bit 12 = 1)
      if (bits[12]) begin
        p.cf = CfCallInd;
      end else if (elm_is_link(bits[11:7])) begin
        p.cf = CfRet;
      end else begin
        p.cf = CfJalr;
      end
    end
    return p;
  endfunction

  // Speculative front-end state saved with a checkpointed branch and restored on a
  // mispredict: the lookup history of the branch's packet, the number of conditional branches
  // of that packet before the branch (not taken, in the history after the lookup), and the
  // return-stack top pointer and entry before the branch updated them. Opaque to the back end.
  typedef struct packed {
    logic [GhistW-1:0]  ghist;
    logic [RasPtrW-1:0] ras_ptr;
    elm_pc_t            ras_top;
    logic [2:0]         br_before;
  } elm_fe_state_t;

  // F0 -> I-cache: fetch request of one aligned 16-byte packet.
  typedef struct packed {
    elm_pc_t vaddr;  // [3:0] are zero
  } elm_ic_req_t;

  // I-cache -> F2: fetch response, in request order.
  typedef struct packed {
    elm_pc_t                   vaddr;   // the request's address
    logic [FetchBytes*8-1:0]   data;    // parcel i in [16*i +: 16]
    elm_pdc_t [FetchParcels-1:0] pdc;   // predecode per parcel
    logic                      fault;   // access or page fault: data is not valid
    exc_cause_e                cause;   // ExcInstrAccess or ExcInstrPage
  } elm_ic_rsp_t;

  // D0 -> decode: one realigned instruction out of the fetch queue.
  typedef struct packed {
    elm_pc_t       pc;
    logic [31:0]   instr;        // 32-bit encoding (an RVC instruction already expanded)
    logic [31:0]   raw;          // original encoding: an RVC parcel in [15:0], [31:16] zero
    logic          is_rvc;
    logic          pred_taken;   // the front end redirected after this instruction
    elm_pc_t       pred_target;  // predicted next PC when pred_taken
    logic          rb_valid;     // a resume-buffer entry holds this branch's fall-through
    logic [RbIdxW-1:0] rb_idx;
    elm_fe_state_t fe_state;     // state to restore if this instruction mispredicts
    logic          fault;        // fetch fault on this instruction
    exc_cause_e    fault_cause;
    logic          fault_hi;     // the fault is on the second parcel: mtval = pc + 2
  } elm_fetch_instr_t;

  // Rename -> front end: a checkpoint was taken for a branch; the front end keeps the state
  // to restore and binds the branch's resume-buffer entry to the checkpoint.
  typedef struct packed {
    logic          valid;
    elm_ckpt_t     ckpt;
    elm_fe_state_t fe_state;
    logic          rb_valid;
    logic [RbIdxW-1:0] rb_idx;
  } elm_ckpt_take_t;

  // ---------------------------------------------------------------------------------------------
  // Micro-operations
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [3:0] {
    FuNone = 4'd0,   // completes at dispatch (system instruction, fence, exception)
    FuAlu  = 4'd1,
    FuBr   = 4'd2,   // branches and jumps; ALU0 only
    FuMul  = 4'd3,
    FuDiv  = 4'd4,
    FuCsr  = 4'd5,   // executed in ALU0 at the ROB head
    FuLd   = 4'd6,
    FuSt   = 4'd7,
    FuAmo  = 4'd8,   // LR, SC and AMOs
    FuFma  = 4'd9,
    FuFmisc = 4'd10, // FP add, convert, compare, moves
    FuFdiv = 4'd11
  } elm_fu_e;

  typedef enum logic [1:0] {
    IqNone = 2'd0,
    IqInt  = 2'd1,
    IqMem  = 2'd2,
    IqFp   = 2'd3
  } elm_iq_e;

  typedef enum logic [1:0] {
    RtNone = 2'd0,   // no register (x0 as a destination or source reads zero)
    RtInt  = 2'd1,
    RtFp   = 2'd2
  } elm_rtype_e;

  typedef enum logic [1:0] {
    Src1Rs1  = 2'd0,
    Src1Pc   = 2'd1,
    Src1Zero = 2'd2,
    Src1Zimm = 2'd3   // CSR immediate: the rs1 field, zero-extended
  } elm_src1_e;

  typedef enum logic [0:0] {
    Src2Rs2 = 1'b0,
    Src2Imm = 1'b1
  } elm_src2_e;

  // op field values per functional unit
  typedef enum logic [4:0] {
    AluAdd  = 5'd0,
    AluSub  = 5'd1,
    AluSll  = 5'd2,
    AluSlt  = 5'd3,
    AluSltu = 5'd4,
    AluXor  = 5'd5,
    AluSrl  = 5'd6,
    AluSra  = 5'd7,
    AluOr   = 5'd8,
    AluAnd  = 5'd9
  } elm_alu_op_e;

  // Branch unit: conditional branches compare rs1 with rs2; JAL and JALR write the link
  // (pc + 2 or pc + 4) to rd; JALR's target is (rs1 + imm) & ~1.
  typedef enum logic [4:0] {
    BrEq   = 5'd0,
    BrNe   = 5'd1,
    BrLt   = 5'd2,
    BrGe   = 5'd3,
    BrLtu  = 5'd4,
    BrGeu  = 5'd5,
    BrJal  = 5'd6,
    BrJalr = 5'd7
  } elm_br_op_e;

  typedef enum logic [4:0] {
    MulLo   = 5'd0,  // MUL, MULW
    MulH    = 5'd1,
    MulHsu  = 5'd2,
    MulHu   = 5'd3
  } elm_mul_op_e;

  typedef enum logic [4:0] {
    DivS  = 5'd0,    // DIV, DIVW
    DivU  = 5'd1,
    RemS  = 5'd2,
    RemU  = 5'd3
  } elm_div_op_e;

  // CSR access: imm[11:0] holds the CSR address; the write operand is rs1 or the zimm field.
  typedef enum logic [4:0] {
    CsrRw = 5'd0,
    CsrRs = 5'd1,
    CsrRc = 5'd2
  } elm_csr_op_e;

  // Memory uops: size in mem_size, sign in mem_unsigned; AMOs carry funct5 in op.
  typedef enum logic [4:0] {
    MemLoad  = 5'd0,
    MemStore = 5'd1
  } elm_mem_op_e;

  // FP operation codes carried in uop.op for FuFma, FuFmisc and FuFdiv (decode and FPU)
  typedef enum logic [4:0] {
    FpMadd   = 5'd0,   // rs1 * rs2 + rs3
    FpMsub   = 5'd1,   // rs1 * rs2 - rs3
    FpNmsub  = 5'd2,   // -(rs1 * rs2) + rs3
    FpNmadd  = 5'd3,   // -(rs1 * rs2) - rs3
    FpMul    = 5'd4,
    FpAdd    = 5'd5,
    FpSub    = 5'd6,
    FpDiv    = 5'd7,
    FpSqrt   = 5'd8,
    FpSgnj   = 5'd9,
    FpSgnjn  = 5'd10,
    FpSgnjx  = 5'd11,
    FpMin    = 5'd12,
    FpMax    = 5'd13,
    FpCvtFF  = 5'd14,  // S <-> D; fp_double gives the destination format
    FpCvtFI  = 5'd15,  // FP to signed integer (word: 32-bit integer)
    FpCvtFIu = 5'd16,  // FP to unsigned integer
    FpCvtIF  = 5'd17,  // signed integer to FP
    FpCvtIFu = 5'd18,  // unsigned integer to FP
    FpMvXF   = 5'd19,  // FMV.X.W / FMV.X.D
    FpMvFX   = 5'd20,  // FMV.W.X / FMV.D.X
    FpEq     = 5'd21,
    FpLt     = 5'd22,
    FpLe     = 5'd23,
    FpClass  = 5'd24
  } elm_fp_op_e;

  typedef enum logic [3:0] {
    SysNone    = 4'd0,
    SysEcall   = 4'd1,
    SysEbreak  = 4'd2,
    SysMret    = 4'd3,
    SysSret    = 4'd4,
    SysWfi     = 4'd5,
    SysFence   = 4'd6,
    SysFenceI  = 4'd7,
    SysSfence  = 4'd8
  } elm_sys_e;

  // One micro-operation. Decode fills the first group, rename and dispatch the second.
  typedef struct packed {
    // From fetch
    elm_pc_t       pc;
    logic [31:0]   raw;           // original encoding (RVC in [15:0])
    logic          is_rvc;
    logic          pred_taken;
    elm_pc_t       pred_target;
    logic          rb_valid;
    logic [RbIdxW-1:0] rb_idx;
    // Decode
    elm_fu_e       fu;
    elm_iq_e       iq;
    logic [4:0]    op;            // elm_*_op_e of the unit, or AMO funct5
    logic          word;          // 32-bit (W) operation, result sign-extended
    elm_cf_e       cf;
    elm_sys_e      sys;
    elm_src1_e     src1;
    elm_src2_e     src2;
    logic [31:0]   imm;           // sign-extended to XLEN on use; U-type already shifted
    logic [4:0]    rs1;
    logic [4:0]    rs2;
    logic [4:0]    rs3;
    logic [4:0]    rd;
    elm_rtype_e    rs1_type;
    elm_rtype_e    rs2_type;
    elm_rtype_e    rs3_type;
    elm_rtype_e    rd_type;
    logic [1:0]    mem_size;      // log2 bytes
    logic          mem_unsigned;
    logic [2:0]    rm;            // FP rounding mode field
    logic          fp_double;     // FP format: double
    logic          needs_ckpt;    // conditional branch or JALR: takes a checkpoint
    logic          serialize;     // issues only at the ROB head (CSR and system uops)
    logic          flush_after;   // commit refetches from the next instruction
    logic          exc_valid;     // decode-time exception (fetch fault, illegal, ecall...)
    exc_cause_e    exc_cause;
    logic          exc_hi;        // fetch fault on the second parcel
    // Rename and dispatch
    elm_preg_t     prs1;
    elm_preg_t     prs2;
    elm_preg_t     prs3;
    elm_preg_t     pdst;
    elm_preg_t     old_pdst;
    logic          prs1_busy;     // at dispatch: source not yet woken
    logic          prs2_busy;
    logic          prs3_busy;
    elm_br_mask_t  br_mask;       // unresolved checkpoints this uop depends on
    elm_ckpt_t     br_tag;        // own checkpoint when needs_ckpt
    elm_rob_idx_t  rob_idx;
    elm_ldq_idx_t  ldq_idx;       // load: own entry; store: load-queue tail at dispatch
    elm_stq_idx_t  stq_idx;       // store: own entry; load: store-queue tail at dispatch
  } elm_uop_t;

  // ---------------------------------------------------------------------------------------------
  // Execution, wakeup, completion, branch resolution and flush
  // ---------------------------------------------------------------------------------------------
  // Wakeup of a physical destination. A wakeup in cycle t lets a consumer be selected in
  // cycle t+1; its operand is then on a result bus or in the register file for its E1 at t+3.
  // A cancel withdraws a wakeup whose value will not come (load miss, replay) and sets the
  // register busy again.
  typedef struct packed {
    logic      valid;
    elm_preg_t pdst;
    logic      fp;
  } elm_wakeup_t;

  // Register write-back (result bus). Written into the register file at the end of the cycle
  // and bypassed to an E1 in the same cycle.
  typedef struct packed {
    logic        valid;
    elm_preg_t   pdst;
    logic        fp;
    logic [63:0] data;
  } elm_wb_t;

  // Completion of a uop into the ROB. A completion may arrive again for a completed entry to
  // set its refetch flag (memory ordering violation); it never clears an exception.
  typedef struct packed {
    logic         valid;
    elm_rob_idx_t rob_idx;
    logic         exc_valid;
    exc_cause_e   exc_cause;
    logic [63:0]  tval;
    logic         refetch;     // flush and refetch from this instruction at the ROB head
    logic [4:0]   fflags;
  } elm_complete_t;

  // Branch resolution from ALU0, registered, at most one per cycle. Every unit kills the uops
  // whose br_mask has bit ckpt when mispredict is set, and clears that bit otherwise.
  typedef struct packed {
    logic         valid;
    elm_ckpt_t    ckpt;
    elm_rob_idx_t rob_idx;
    logic         mispredict;
    logic         taken;
    elm_pc_t      target;      // correct next PC (the fall-through when not taken)
    elm_pc_t      pc;          // the branch
    logic         is_rvc;
    elm_cf_e      cf;
  } elm_br_update_t;

  // Commit flush: trap, interrupt, return, serializing instruction or refetch. Every unit
  // drops all speculative state; the front end restarts at pc.
  typedef struct packed {
    logic    valid;
    elm_pc_t pc;
  } elm_flush_t;

  // Load or store issued to an address pipe after register read (exu -> LSU, cycle M0).
  typedef struct packed {
    logic        valid;
    elm_uop_t    uop;
    logic [63:0] base;         // rs1 value; M0 adds the sign-extended imm
  } elm_mem_issue_t;

  // Store data issued to the store queue (exu -> LSU).
  typedef struct packed {
    logic         valid;
    elm_stq_idx_t stq_idx;
    elm_rob_idx_t rob_idx;
    elm_br_mask_t br_mask;
    logic [63:0]  data;
  } elm_std_issue_t;

  // CSR access from ALU0 (uop at the ROB head) to the CSR file in the commit unit: a read
  // request in I1 (response registered, in E1) and the write request registered from E1; the
  // CSR file performs the write only when legal.
  typedef struct packed {
    logic         valid;
    elm_csr_op_e  op;
    logic [11:0]  addr;
    logic [63:0]  wdata;
    logic         write;       // CSRRW always; CSRRS/CSRRC when rs1 or zimm is not zero
    logic         read;        // CSRRW only reads when rd is not x0
    elm_rob_idx_t rob_idx;
    // SFENCE.VMA at the ROB head: no CSR access; wdata holds the rs1 value, the commit unit
    // keeps the operands until the fence retires.
    logic         sfence;
    logic         sfence_by_addr;  // rs1 is not x0
    logic         sfence_by_asid;  // rs2 is not x0
    logic [15:0]  sfence_asid;     // rs2 value, bits 15:0
  } elm_csr_req_t;

  typedef struct packed {
    logic [63:0] rdata;
    logic        illegal;      // access not allowed: illegal-instruction exception
  } elm_csr_rsp_t;

  // CSR state broadcast from the commit unit to the units that depend on it.
  typedef struct packed {
    priv_e       priv;         // current privilege
    logic        mprv;
    priv_e       mpp;
    logic        sum;
    logic        mxr;
    logic        tvm;
    logic        tw;
    logic        tsr;
    logic [1:0]  fs;           // FP state; 0 = off: FP instructions are illegal
    logic [2:0]  frm;
    logic [3:0]  satp_mode;
    logic [15:0] satp_asid;
    logic [43:0] satp_ppn;
  } elm_csr_ctrl_t;

  // ROB entry as seen by the commit unit at the head.
  typedef struct packed {
    elm_pc_t      pc;
    logic [31:0]  raw;
    logic         is_rvc;
    logic [4:0]   rd;
    elm_rtype_e   rd_type;
    elm_preg_t    pdst;
    elm_preg_t    old_pdst;
    logic         is_load;
    logic         is_store;
    logic         is_csr;
    logic         is_br;       // took a checkpoint
    elm_sys_e     sys;
    logic         serialize;
    logic         flush_after;
    logic         complete;
    logic         exc_valid;
    exc_cause_e   exc_cause;
    logic [63:0]  tval;
    logic         refetch;
    logic [4:0]   fflags;
  } elm_rob_entry_t;

  // Retirement of one instruction (commit -> rename, LSU and the commit monitor).
  typedef struct packed {
    logic         valid;
    elm_pc_t      pc;
    logic [31:0]  instr;       // raw encoding
    logic         is_rvc;
    logic         rd_we;
    logic         rd_fp;
    logic [4:0]   rd;
    elm_preg_t    pdst;
    logic         is_load;
    logic         is_store;
    logic [1:0]   priv;
    elm_preg_t    old_pdst;    // freed at retirement
  } elm_retire_t;

  // Synchronized interrupt lines (core clock domain).
  typedef struct packed {
    logic m_ext;
    logic s_ext;
    logic m_timer;
    logic s_timer;
    logic m_soft;
    logic s_soft;
  } elm_irq_t;

  // ---------------------------------------------------------------------------------------------
  // Translation (micro-TLB lookups)
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    AccFetch = 2'd0,
    AccLoad  = 2'd1,
    AccStore = 2'd2
  } elm_access_e;

  // Lookup request in cycle t; the response is registered and valid in cycle t+1.
  typedef struct packed {
    logic         valid;
    logic [63:0]  vaddr;
    elm_access_e  access;
  } elm_tlb_req_t;

  typedef struct packed {
    logic              valid;       // the request of the previous cycle
    logic              hit;         // translation present (always, in bare and M-mode)
    logic [PaddrW-1:0] paddr;
    elm_pma_attr_t     pma;
    logic              page_fault;
    logic              access_fault; // PMA or PMP forbids the access
  } elm_tlb_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Load-store unit <-> D-cache
  // ---------------------------------------------------------------------------------------------
  // Load pipe: index in M0 (cycle of the address add), physical address in M2, response in M2.
  typedef struct packed {
    logic                valid;
    logic [PageOffW-1:0] vidx;     // untranslated index: set [11:6], bank [5:4]
    logic                oldest;   // from a register: the load is the load-queue head
  } elm_dc_ld_req_t;

  // Load PC bits [LdPcW:1] that come with a load to the D-cache (stride prefetcher training)
  localparam int unsigned LdPcW = 12;

  typedef struct packed {
    logic              valid;      // the load of M0 two cycles ago is still wanted
    logic [PaddrW-1:0] paddr;
    logic              cacheable;  // from the TLB's PMA; a miss of a cacheable load allocates
    logic [LdqIdxW:0]  ldq_idx;    // for the MSHR's list of waiting loads
    logic              pc_valid;   // pc holds the load's PC (not a replay from the load queue)
    logic [LdPcW-1:0]  pc;         // PC bits [LdPcW:1]
  } elm_dc_ld_tag_t;

  typedef struct packed {
    logic                  hit;
    logic [RowBytes*8-1:0] data;       // the 16-byte row, ECC-corrected when ecc_single
    logic                  ecc_single; // corrected error: the cache scrubs, the load replays
    logic                  ecc_double; // uncorrectable error in the row
    logic                  miss_ok;    // miss accepted: MSHR allocated or merged
    logic [2:0]            mshr_id;
    logic                  nack;       // replay: bank conflict, MSHR full or line busy
  } elm_dc_ld_rsp_t;

  // Refill beat broadcast (D-cache -> LSU): loads waiting on mshr_id complete from the beat
  // whose index equals their bank.
  typedef struct packed {
    logic                  valid;
    logic [2:0]            mshr_id;
    logic [1:0]            beat;
    logic [RowBytes*8-1:0] data;
    logic                  err;        // bus error: the waiting loads take an access fault
  } elm_dc_refill_t;

  // Committed store (store buffer -> D-cache merge buffer), one per cycle, valid/ready.
  typedef struct packed {
    logic [PaddrW-1:0]   paddr;        // byte address of data byte 0 of the row
    logic [RowBytes*8-1:0] data;       // positioned in the 16-byte row of paddr[3:0]
    logic [RowBytes-1:0] be;
  } elm_dc_st_req_t;

  // ---------------------------------------------------------------------------------------------
  // Caches <-> bus interface unit
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    BiuRdLine  = 2'd0,   // 4-beat WRAP read, critical 16 bytes first
    BiuWrLine  = 2'd1,   // 4-beat INCR write of a whole line
    BiuRdWord  = 2'd2,   // single-beat device read, exact size
    BiuWrWord  = 2'd3    // single-beat device write, exact size and strobes
  } elm_biu_op_e;

  typedef enum logic [1:0] {
    BusOkay    = 2'd0,
    BusSlvErr  = 2'd1,
    BusDecErr  = 2'd2,
    BusTimeout = 2'd3
  } elm_bus_err_e;

  typedef struct packed {
    elm_biu_op_e           op;
    logic [PaddrW-1:0]     addr;     // line reads: the critical row; words: exact address
    logic [2:0]            size;     // log2 bytes of a word access
    logic [3:0]            tag;      // client's slot (MSHR, miss slot, write-back entry)
    logic                  instr;    // AxPROT[2]
    logic                  priv;     // AxPROT[0]
    logic [LineBytes*8-1:0] wdata;   // line writes: whole line; word writes: row in [127:0]
    logic [RowBytes-1:0]   wstrb;    // word writes
  } elm_biu_req_t;

  // One response beat (reads) or write response, always accepted by the client.
  typedef struct packed {
    logic                  valid;
    logic [3:0]            tag;
    logic [1:0]            beat;     // row index within the line of this beat
    logic                  last;
    logic [RowBytes*8-1:0] data;
    elm_bus_err_e          err;
  } elm_biu_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Snoop channel from the cluster L2 (ACE-style channel names)
  // ---------------------------------------------------------------------------------------------
  // invalidate: drop the line (dirty data is discarded and reported); clean: write dirty data
  // back through CD and keep the line clean; clean-and-invalidate: both.
  typedef enum logic [1:0] {
    SnoopInv      = 2'd0,
    SnoopClean    = 2'd1,
    SnoopCleanInv = 2'd2
  } elm_snoop_op_e;

  typedef struct packed {
    elm_snoop_op_e          op;
    logic [AxiAddrW-1:6]    line_addr;
  } elm_snoop_ac_t;

  typedef struct packed {
    logic hit;
    logic dirty;
    logic data_follows;    // four CD beats follow, in line order
  } elm_snoop_cr_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic                last;
  } elm_snoop_cd_t;

  typedef struct packed {
    elm_snoop_ac_t ac;
    logic          ac_valid;
    logic          cr_ready;
    logic          cd_ready;
  } elm_snoop_req_t;

  typedef struct packed {
    logic          ac_ready;
    elm_snoop_cr_t cr;
    logic          cr_valid;
    elm_snoop_cd_t cd;
    logic          cd_valid;
  } elm_snoop_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Debug Module Interface (the default DMI request and response types of elm_core)
  // ---------------------------------------------------------------------------------------------
  // The debug transport (JTAG DTM) is outside the block; it reaches the Debug Module through one
  // DMI port: a request channel (valid/ready) and a response channel (valid/ready), one response
  // per request, in request order (RISC-V External Debug Support, Debug Module Interface).
  localparam int unsigned DmiAddrW = 7;  // Debug Module registers 0x00 to 0x7F
  localparam int unsigned DmiDataW = 32;

  typedef enum logic [1:0] {
    DmiOpNop   = 2'd0,
    DmiOpRead  = 2'd1,
    DmiOpWrite = 2'd2
  } elm_dmi_op_e;

  typedef enum logic [1:0] {
    DmiRespSuccess = 2'd0,
    DmiRespFailed  = 2'd2,
    DmiRespBusy    = 2'd3
  } elm_dmi_resp_e;

  typedef struct packed {
    logic                req_valid;
    logic [DmiAddrW-1:0] addr;
    logic [DmiDataW-1:0] data;
    elm_dmi_op_e         op;
    logic                rsp_ready;
  } elm_dmi_req_t;

  typedef struct packed {
    logic                req_ready;
    logic                rsp_valid;
    logic [DmiDataW-1:0] data;
    elm_dmi_resp_e       resp;
  } elm_dmi_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // AXI4 (the default request and response types of elm_core)
  // ---------------------------------------------------------------------------------------------
  localparam logic [1:0] AxiBurstFixed = 2'b00;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [1:0] AxiBurstWrap = 2'b10;
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExOkay = 2'b01;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;

  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [AxiAddrW-1:0] addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
    logic                lock;
    logic [3:0]          cache;
    logic [2:0]          prot;
    logic [3:0]          qos;
  } elm_axi_ax_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } elm_axi_w_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [1:0]        resp;
  } elm_axi_b_t;

  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [AxiDataW-1:0] data;
    logic [1:0]          resp;
    logic                last;
  } elm_axi_r_t;

  typedef struct packed {
    elm_axi_ax_t aw;
    logic        aw_valid;
    elm_axi_w_t  w;
    logic        w_valid;
    logic        b_ready;
    elm_axi_ax_t ar;
    logic        ar_valid;
    logic        r_ready;
  } elm_axi_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       w_ready;
    elm_axi_b_t b;
    logic       b_valid;
    logic       ar_ready;
    elm_axi_r_t r;
    logic       r_valid;
  } elm_axi_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Error events (unit -> safety unit)
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [3:0] {
    ErrSrcNone    = 4'd0,
    ErrSrcIcTag   = 4'd1,
    ErrSrcIcData  = 4'd2,
    ErrSrcDcTag   = 4'd3,
    ErrSrcDcData  = 4'd4,
    ErrSrcTlb     = 4'd5,
    ErrSrcIntRf   = 4'd6,
    ErrSrcFpRf    = 4'd7,
    ErrSrcBusRead = 4'd8,
    ErrSrcBusWrite = 4'd9,
    ErrSrcTimeout = 4'd10,
    ErrSrcWatchdog = 4'd11
  } elm_err_src_e;

  typedef enum logic [1:0] {
    SevCorrected   = 2'd0,
    SevUncorrected = 2'd1,
    SevFatal       = 2'd2
  } elm_err_sev_e;

  typedef struct packed {
    logic              valid;
    elm_err_src_e      src;
    elm_err_sev_e      sev;
    logic [PaddrW-1:0] addr;
    logic [15:0]       syndrome;
  } elm_err_event_t;

  // ---------------------------------------------------------------------------------------------
  // Floating-point unit (FP issue -> FPU pipes -> FP or integer write-back)
  // ---------------------------------------------------------------------------------------------
  // One FP operation after register read. Operands are raw 64-bit register values: single
  // values NaN-boxed as held in the FP file; for FCVT.S/D.* and FMV.*.X operand a is the
  // integer source. rm is resolved (DYN already replaced by fcsr.frm, never 101/110/111).
  typedef struct packed {
    logic         valid;
    elm_fp_op_e   op;
    logic         fp_double;   // format of the operation (destination format of FCVT.S.D/D.S)
    logic         word;        // integer side of FCVT/FMV is 32-bit (W, WU, X.W, W.X)
    logic [2:0]   rm;          // resolved rounding mode
    logic [63:0]  a;
    logic [63:0]  b;
    logic [63:0]  c;
    elm_preg_t    pdst;
    logic         pdst_fp;     // destination in the FP file (else the integer file)
    elm_rob_idx_t rob_idx;
    elm_br_mask_t br_mask;
  } elm_fpu_req_t;

  // Result of one FP operation: data for the destination file (single results NaN-boxed;
  // integer results sign-extended as the ISA defines) and the exception flags of this uop,
  // accrued into fflags at commit (NV, DZ, OF, UF, NX in bits 4..0).
  typedef struct packed {
    logic         valid;
    logic [63:0]  data;
    logic [4:0]   fflags;
    elm_preg_t    pdst;
    logic         pdst_fp;
    elm_rob_idx_t rob_idx;
    elm_br_mask_t br_mask;
  } elm_fpu_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // D-cache atomic port (LSU at the ROB head, MMU walkers -> D-cache)
  // ---------------------------------------------------------------------------------------------
  // Read-modify-write accesses performed in the D-cache on a line held unique: snoops to the
  // line wait until the operation has written (a bounded wait, no AXI response involved once
  // the line is present). One request at a time per port (valid/ready); one response per
  // accepted request, in order, always accepted by the client.
  typedef enum logic [2:0] {
    DcaRead = 3'd0,  // aligned read (walker PTE read); no reservation, no write
    DcaLr   = 3'd1,  // load-reserved: read and set the reservation on the line
    DcaSc   = 3'd2,  // store-conditional: write when the reservation holds; clears it
    DcaAmo  = 3'd3,  // AMO: read, combine with wdata by amo_op, write
    DcaCas  = 3'd4   // compare-and-swap of 8 bytes (A/D update): write wdata if mem == cmp
  } elm_dca_op_e;

  typedef struct packed {
    elm_dca_op_e       op;
    logic [4:0]        amo_op;     // AMO funct5 (instr[31:27]) for DcaAmo
    logic [PaddrW-1:0] paddr;      // naturally aligned to the size
    logic [1:0]        size;       // log2 bytes: 2 word, 3 double
    logic [63:0]       wdata;      // SC data, AMO operand, CAS new value
    logic [63:0]       cmp;        // CAS expected value
    logic [1:0]        client;     // requester's tag, returned with the response
  } elm_dca_req_t;

  typedef struct packed {
    logic              valid;
    logic [1:0]        client;
    logic [63:0]       rdata;      // memory value before the operation (words sign-extended)
    logic              fail;       // SC without reservation or CAS mismatch: nothing written
    logic              bus_err;    // the line's refill returned a bus error: access fault
    logic              ecc_err;    // uncorrectable data error in a dirty line: cause 19
  } elm_dca_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Translation control from the commit unit to the MMU
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned MaxPmpRegions = 16;

  // One PMP entry as held in the CSRs: pmpcfg byte (L, 00, A[1:0], X, W, R) and pmpaddr
  // (physical address bits 55:2).
  typedef struct packed {
    logic [7:0]          cfg;
    logic [PaddrW-3:0]   addr;
  } elm_pmp_entry_t;

  typedef elm_pmp_entry_t [MaxPmpRegions-1:0] elm_pmp_state_t;

  // SFENCE.VMA at the ROB head: flush matching entries of every TLB level and the walk cache
  // and mark in-flight walks stale. by_addr: rs1 != x0 (vaddr given); by_asid: rs2 != x0.
  typedef struct packed {
    logic        valid;
    logic        by_addr;
    logic        by_asid;
    logic [63:0] vaddr;
    logic [15:0] asid;
  } elm_sfence_t;

  // ---------------------------------------------------------------------------------------------
  // Performance events (one-cycle pulses or per-cycle counts) for mhpmcounter3 and up
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic       br_mispredict;   // branch resolution with a mispredict
    logic       ic_miss;         // I-cache line refill requested (miss or next-line prefetch)
    logic       dc_miss;         // D-cache line refill requested (miss or stride prefetch)
    logic       itlb_miss;
    logic       dtlb_miss;
    logic       l2tlb_miss;
    logic       walk;            // page-table walk started
    logic       order_refetch;   // memory-ordering violation refetch at the ROB head
    logic       iq_full_stall;   // dispatch stalled by a full issue queue
    logic       dc_prefetch;     // line prefetch issued by the stride prefetcher
    logic       rob_full_stall;  // dispatch stalled by a full ROB
    logic       fq_empty;        // decode found the fetch queue empty
  } elm_perf_events_t;

  // ---------------------------------------------------------------------------------------------
  // Unit sections: definitions added by each unit go below its own heading
  // ---------------------------------------------------------------------------------------------
  // MMU (micro-TLB <-> L2 TLB and walkers)
  localparam int unsigned VpnW = 27;  // Sv39 virtual page number, VA[38:12]
  localparam int unsigned PageNumW = PaddrW - PageOffW;  // physical page number, PA[55:12]
  localparam int unsigned AsidW = 16;
  localparam int unsigned VpnLevelW = 9;  // one level's VPN field
  localparam int unsigned MaxWalkers = 2;

  // Page size of a TLB entry (level of its leaf PTE)
  typedef enum logic [1:0] {
    Pg4K = 2'd0,
    Pg2M = 2'd1,
    Pg1G = 2'd2
  } elm_pg_size_e;

  // Leaf PTE permission and status bits
  typedef struct packed {
    logic r;
    logic w;
    logic x;
    logic u;
    logic a;
    logic d;
  } elm_pte_perm_t;

  // PMP result of one page, computed at fill: read, write, execute allowed for an access with
  // effective privilege M and for one with S or U.
  typedef struct packed {
    logic m_r;
    logic m_w;
    logic m_x;
    logic su_r;
    logic su_w;
    logic su_x;
  } elm_pmp_perm_t;

  // Micro-TLB entry. An identity entry (Bare or effective privilege M) holds one 4 KB
  // physical page in page and ppn; a translated entry holds the VPN zero-extended in page.
  typedef struct packed {
    logic            ident;
    logic [PageNumW-1:0] page;
    logic [AsidW-1:0] asid;
    logic            g;
    elm_pg_size_e    size;
    elm_pte_perm_t   perm;
    logic [PageNumW-1:0] ppn;
    elm_pma_attr_t   pma;
    elm_pmp_perm_t   pmp;
  } elm_tlb_entry_t;

  // L2 TLB entry: a leaf PTE as found by the walk (vpn bits below the page size unused)
  typedef struct packed {
    logic [VpnW-1:0]  vpn;
    logic [AsidW-1:0] asid;
    logic             g;
    elm_pg_size_e     size;
    elm_pte_perm_t    perm;
    logic [PageNumW-1:0]  ppn;
  } elm_l2tlb_entry_t;

  // Micro-TLB miss toward the MMU (valid/ready; one outstanding miss per micro-TLB)
  typedef struct packed {
    logic            ident;      // identity fill (Bare or effective privilege M)
    logic [PageNumW-1:0] page;       // VPN zero-extended, or the physical page of an identity fill
    elm_access_e     access;
    logic            ad_update;  // the entry is present with A or D clear: walk and set them
    logic            at_head;    // the access is at the ROB head: the walk may set A and D
  } elm_tlb_miss_t;

  // Walk request (elm_mmu -> elm_ptw)
  typedef struct packed {
    logic [VpnW-1:0]  vpn;
    logic [AsidW-1:0] asid;
    logic [PageNumW-1:0]  root;       // satp.PPN
    elm_access_e      access;
    priv_e            eff_priv;   // effective privilege of the access
    logic             sum;
    logic             mxr;
    logic             ad_allow;   // A and D may be set (fetch, or a data access at the ROB head)
    logic             ad_update;  // requested to set A or D of a present entry (never merged)
  } elm_ptw_cmd_t;

  typedef enum logic [1:0] {
    FillEntry       = 2'd0,  // write entry
    FillPageFault   = 2'd1,  // the walk found no valid leaf: page fault for page
    FillAccessFault = 2'd2,  // a PTE read was refused by PMP or PMA, or took a bus error
    FillRetry       = 2'd3   // nothing to fill (stale walk, failed A/D update): look up again
  } elm_tlb_fill_e;

  // Answer to the outstanding miss of a micro-TLB (one cycle)
  typedef struct packed {
    logic            valid;
    elm_tlb_fill_e   kind;
    logic [PageNumW-1:0] page;       // the page of the miss
    logic [AsidW-1:0] asid;      // satp.ASID of the walk (fault records)
    elm_tlb_entry_t  entry;
  } elm_tlb_fill_t;

  // Access permission of a leaf PTE (privileged specification, "Sv32" address translation
  // process, steps 5 and 6, and the SUM and MXR fields of mstatus)
  function automatic logic elm_pte_perm_ok(elm_pte_perm_t perm, elm_access_e access,
                                           priv_e eff_priv, logic sum, logic mxr);
    logic ok;
    case (access)
      AccFetch: ok = perm.x;
      AccLoad:  ok = perm.r || (mxr && perm.x);
      AccStore: ok = perm.w;
      default:  ok = 1'b0;
    endcase
    if ((eff_priv == PrivU) && !perm.u) begin
      ok = 1'b0;
    end
    if ((eff_priv == PrivS) && perm.u && ((access == AccFetch) || !sum)) begin
      ok = 1'b0;
    end
    return ok;
  endfunction

  // (end of MMU section)

  // Load-store unit

  // Store-set prediction of one dispatch slot for the memory issue queue, one cycle after
  // dispatch (D1). hint: the load or store hit the SSIT (registered, early in the cycle);
  // valid: its set has a last fetched store, stq_idx (from the LFST, later in the cycle).
  typedef struct packed {
    logic         hint;
    logic         valid;
    elm_stq_idx_t stq_idx;
  } elm_ssp_iq_pred_t;

  // (end of load-store unit section)

  // D-cache

  // Atomic ports of elm_dcache: port 0 from the LSU (LR, SC, AMO at the ROB head), port 1 from
  // the MMU walkers (PTE reads, A/D compare-and-swap).
  localparam int unsigned DcaNumPorts = 2;
  localparam int unsigned DcaPortLsu = 0;
  localparam int unsigned DcaPortMmu = 1;

  // (end of D-cache section)

  // Floating-point rename, issue and register file

  // FP pipeline latencies in cycles from the FPU request (the cycle after register read) to
  // the result on its bus: FMA port P0 and misc port P1. Wakeups are scheduled from them.
  localparam int unsigned FpFmaLatency = 4;
  localparam int unsigned FpMiscLatency = 3;

  // Number of FP result buses (FP register-file write ports and FP wakeups): the FMA port,
  // the misc port, the divide/square-root unit and each load pipe.
  function automatic int unsigned elm_fp_wb_ports(elm_cfg_t cfg);
    return 3 + cfg.NumAddrPipes;
  endfunction

  // Number of ROB completion ports of the FP side: FMA, misc (FP destination) and
  // divide/square root. FP uops with an integer destination complete through the integer
  // port that writes their result.
  localparam int unsigned FpCompletePorts = 3;

  // FP-to-integer result (FP side -> integer execution): a result of the misc pipe for the
  // integer file, written through the integer write slot of the multiplier and divider port.
  typedef struct packed {
    logic         valid;
    elm_preg_t    pdst;
    logic [63:0]  data;
    logic [4:0]   fflags;
    elm_rob_idx_t rob_idx;
    elm_br_mask_t br_mask;
  } elm_f2i_res_t;

  // (end of FP section)

  // Safety unit
  // Custom safety CSRs: the commit unit's CSR file forwards 0x7C0-0x7CF to the safety unit.
  localparam logic [11:0] SafetyCsrBase = 12'h7C0;
  localparam int unsigned SafetyCsrOffW = 4;

  // CSR write forwarded by the CSR file (legal write of the uop at the ROB head, after its
  // read-modify-write); the read data returns combinationally for csr_req.addr.
  typedef struct packed {
    logic                     valid;
    logic [SafetyCsrOffW-1:0] off;    // address - SafetyCsrBase
    logic [63:0]              wdata;  // final value (CSRRS/CSRRC already applied)
  } elm_safety_csr_wr_t;

  // Protected arrays with a one-shot fault-injection register each.
  localparam int unsigned NumInjArrays = 10;
  typedef enum logic [3:0] {
    InjIcTag     = 4'd0,
    InjIcData    = 4'd1,
    InjDcTag     = 4'd2,
    InjDcData    = 4'd3,
    InjL2Tlb     = 4'd4,
    InjWalkCache = 4'd5,
    InjIntRf     = 4'd6,
    InjFpRf      = 4'd7,
    InjItlb      = 4'd8,
    InjDtlb      = 4'd9
  } elm_inj_array_e;

  // One armed injection: the next write of the array (to index idx, or to any index when
  // any_idx) stores its code word with bit bitpos flipped, and bit bitpos + 1 too when dbl
  // (positions wrap within the word). The owner pulses its done bit in the cycle of that
  // write (the L2 TLB, the walk cache and the micro-TLBs: in the next cycle, from a register);
  // the safety unit then disarms the register.
  typedef struct packed {
    logic        arm;
    logic        dbl;
    logic        any_idx;
    logic [15:0] idx;
    logic [7:0]  bitpos;
  } elm_inj_t;

  typedef elm_inj_t [NumInjArrays-1:0] elm_inj_vec_t;

  // Error event inputs of the safety unit, one per reporting port (units with two reports
  // in one cycle have two ports).
  localparam int unsigned NumErrPorts = 12;
  typedef enum logic [3:0] {
    ErrPortIcache  = 4'd0,
    ErrPortDcache  = 4'd1,   // D-cache event 0 (load pipe 0)
    ErrPortExu     = 4'd2,
    ErrPortBiu     = 4'd3,
    ErrPortTimeout = 4'd4,
    ErrPortMmu     = 4'd5,   // L2 TLB and walk cache
    ErrPortFpRf    = 4'd6,
    ErrPortSpare   = 4'd7,   // commit watchdog
    ErrPortDcache1 = 4'd8,   // D-cache event 1 (load pipe 1, or the controller)
    ErrPortDcache2 = 4'd9,   // D-cache event 2 (the controller with two load pipes)
    ErrPortItlb    = 4'd10,
    ErrPortDtlb    = 4'd11
  } elm_err_port_e;

  // Bus response-timer and safe-state control (safety unit -> BIU).
  typedef struct packed {
    logic [15:0] tick_div;   // response-timer tick every tick_div + 1 core cycles
    logic [7:0]  timeout;    // ticks before an outstanding ID times out; 0 = timers off
    logic        stop;       // safe-state sequence: grant no new transaction
    logic        abandon;    // drain limit reached: end every open transaction now
  } elm_biu_safety_t;

  // Register-file ECC flag of a uop (register read in I1, reported in E1). The FP register
  // file reuses this path: single sets refetch on the uop, double sets cause 19.
  typedef struct packed {
    logic         valid;
    elm_rob_idx_t rob_idx;
    logic         dbl;
  } elm_rf_ecc_flag_t;

  // ECC check of one register-file read (I1): the read returned array data of a register
  // written since reset (checked), and its decode found a single- or double-bit error.
  typedef struct packed {
    logic       checked;
    logic       single;
    logic       dbl;
    logic [7:0] syndrome;
  } elm_rf_check_t;

  // (end of safety unit section)

  // Commit and privilege

  // Debug mode and triggers (RISC-V Debug Specification 1.0), shared by decode, the commit
  // unit and the Debug Module (rtl/debug/elm_dbg_pkg.sv holds the Debug Module's own).
  localparam logic [31:0] InstrDret = 32'h7B20_0073;

  // ---------------------------------------------------------------------------------------------
  // Debug CSRs (Core Debug Registers); 0x7B4 and 0x7B5 shadow arg0 and arg1 (hartinfo).
  // dcsr.nmip (bit 3) and dcsr.stoptime (bit 9) read 0.
  // ---------------------------------------------------------------------------------------------
  localparam logic [11:0] CsrDcsr = 12'h7B0;
  localparam logic [11:0] CsrDpc = 12'h7B1;
  localparam logic [11:0] CsrDscratch0 = 12'h7B2;
  localparam logic [11:0] CsrDscratch1 = 12'h7B3;
  localparam logic [11:0] CsrDdata0 = 12'h7B4;
  localparam logic [11:0] CsrDdata1 = 12'h7B5;

  // dcsr fields
  localparam int unsigned DcsrPrvLo = 0;
  localparam int unsigned DcsrStep = 2;
  localparam int unsigned DcsrMprven = 4;
  localparam int unsigned DcsrCauseLo = 6;
  localparam int unsigned DcsrStopcount = 10;
  localparam int unsigned DcsrStepie = 11;
  localparam int unsigned DcsrEbreaku = 12;
  localparam int unsigned DcsrEbreaks = 13;
  localparam int unsigned DcsrEbreakm = 15;
  localparam int unsigned DcsrDebugverLo = 28;
  localparam logic [3:0] DcsrDebugver = 4'd4;

  // dcsr.cause
  typedef enum logic [2:0] {
    DbgCauseNone     = 3'd0,
    DbgCauseEbreak   = 3'd1,
    DbgCauseTrigger  = 3'd2,
    DbgCauseHaltreq  = 3'd3,
    DbgCauseStep     = 3'd4,
    DbgCauseResethalt = 3'd5
  } elm_dbg_cause_e;

  // pc of every fed instruction
  localparam logic [PcW-1:0] DbgFeedPc = PcW'(40'h800);

  // ---------------------------------------------------------------------------------------------
  // Debug Module <-> commit unit
  // ---------------------------------------------------------------------------------------------
  // Halt requests toward the hart (levels).
  typedef struct packed {
    logic halt;        // dmcontrol.haltreq of the selected hart
    logic reset_halt;  // halt-on-reset pending since the last core reset
  } elm_dbg_req_t;

  // Hart state and fed-instruction completion toward the Debug Module.
  typedef struct packed {
    logic halted;      // debug mode
    logic done;        // pulse: the fed instruction retired or raised an exception
    logic exc;         // with done: it raised an exception (no trap was taken)
    logic refeed;      // pulse: the fed instruction was flushed for a refetch: feed it again
  } elm_dbg_rsp_t;

  // Write of a data CSR by a fed instruction.
  typedef struct packed {
    logic        valid;
    logic        idx;    // 0: arg0 (0x7B4), 1: arg1 (0x7B5)
    logic [63:0] wdata;
  } elm_dbg_data_wr_t;

  // ---------------------------------------------------------------------------------------------
  // Fault-class counts (safety unit -> elm_core port, compared by the lockstep top)
  // ---------------------------------------------------------------------------------------------
  // Per class (FaultClsCorrected, FaultClsUncorrected, FaultClsFatal) the Gray count of the
  // core cycles with an event of that class: core-domain registers of the safety unit, which
  // carry the events into its reference domain. A count must not wrap between two reference
  // samples (the safety unit checks its width against the clock ratio).
  localparam int unsigned FaultClsCntW = 3;
  localparam int unsigned NumFaultCls = 3;
  localparam int unsigned FaultClsCorrected = 0;
  localparam int unsigned FaultClsUncorrected = 1;
  localparam int unsigned FaultClsFatal = 2;
  typedef logic [NumFaultCls-1:0][FaultClsCntW-1:0] elm_fault_cls_t;

  // ---------------------------------------------------------------------------------------------
  // Trigger module (Sdtrig): CSRs and the configuration the match logic uses
  // ---------------------------------------------------------------------------------------------
  localparam logic [11:0] CsrTselect = 12'h7A0;
  localparam logic [11:0] CsrTdata1 = 12'h7A1;
  localparam logic [11:0] CsrTdata2 = 12'h7A2;
  localparam logic [11:0] CsrTdata3 = 12'h7A3;
  localparam logic [11:0] CsrTinfo = 12'h7A4;
  localparam logic [11:0] CsrTcontrol = 12'h7A5;  // with Cfg.Tcontrol only

  // tdata1.type
  localparam logic [3:0] TrigTypeIcount = 4'd3;
  localparam logic [3:0] TrigTypeMc6 = 4'd6;
  localparam logic [3:0] TrigTypeOff = 4'd15;

  // tdata1 match (mcontrol6)
  typedef enum logic [1:0] {
    TrigMatchEq   = 2'd0,
    TrigMatchNapot = 2'd1,
    TrigMatchGe   = 2'd2,
    TrigMatchLt   = 2'd3
  } elm_trig_match_e;

  // One trigger as the match logic sees it (an execute-address mcontrol6 trigger).
  typedef struct packed {
    logic            exec;    // type mcontrol6 with execute set
    logic            action;  // 1: enter debug mode (dcsr.cause 2); 0: breakpoint exception
    logic            chain;   // the next trigger must match too
    elm_trig_match_e match;
    logic            m;
    logic            s;
    logic            u;
    logic [63:0]     tdata2;
    logic [63:0]     care;    // NAPOT: the address bits compared
    logic            load;    // type mcontrol6 with load set (address match, select 0)
    logic            store;   // type mcontrol6 with store set (address match, select 0)
    logic            icount;      // type icount (m, s, u and action are its fields)
    logic            ic_pending;  // icount.pending: fires before the next instruction
    logic            ic_count;    // icount.count is not zero
  } elm_trig_cfg_t;

  // Result of matching one address against every trigger.
  typedef struct packed {
    logic                   fire;    // a chain of triggers fires
    logic                   action;  // of the last trigger of the firing chain
    logic [MaxTriggers-1:0] hit;     // triggers that matched (hit0 is set)
  } elm_trig_res_t;

  // Load and store address triggers: the trigger state the load-store unit's address pipes
  // match against (commit -> LSU, registered in the LSU), and the LSU's record of the oldest
  // memory uop that a trigger fired on (LSU -> commit): the commit unit takes its action and
  // hit bits when that uop reaches the ROB head with its breakpoint exception.
  typedef struct packed {
    elm_trig_cfg_t [MaxTriggers-1:0] trig;
    priv_e                           priv;
    logic                            mie;    // M-mode rule: mstatus.MIE (tcontrol.mte)
    logic                            dmode;  // debug mode: no trigger matches
    logic                            sie;       // sstatus.SIE (S-mode rule)
    logic                            bp_deleg;  // medeleg delegates breakpoints
  } elm_lsu_trig_cfg_t;

  typedef struct packed {
    logic                   valid;
    elm_rob_idx_t           rob_idx;
    logic                   action;  // 1: enter debug mode (dcsr.cause 2)
    logic [MaxTriggers-1:0] hit;
  } elm_lsu_trig_rec_t;

  // (end of commit section)

  // Front end and issue

  // (end of front end and issue section)

  // Load-speculation masks (issue queues, integer and FP execution). A mask holds LdShadow
  // bits per address pipe, bit LdShadow * pipe + age: the value depends on that pipe's load
  // woken age cycles before. A module's mask is LdShadow * NumAddrPipes bits wide; it is
  // passed here zero-extended to the widest configuration (the bound of elm_cfg_fits) and the
  // result cut back, so the pipes a configuration lacks stay zero.
  localparam int unsigned MaxAddrPipes = 2;
  localparam int unsigned MaxSpecW = LdShadow * MaxAddrPipes;
  typedef logic [MaxSpecW-1:0] elm_spec_t;
  typedef logic [MaxAddrPipes-1:0] elm_ldc_t;  // a registered load cancel per address pipe

  // The mask one cycle later: every bit moves to the next age; the oldest age leaves.
  function automatic elm_spec_t elm_spec_age(input elm_spec_t m);
    elm_spec_t r;
    r = '0;
    for (int unsigned p = 0; p < MaxAddrPipes; p++) begin
      for (int unsigned a = 1; a < LdShadow; a++) begin
        r[p*LdShadow+a] = m[p*LdShadow+a-1];
      end
    end
    return r;
  endfunction

  // The value depends on a load whose cancel (ldc, registered, age LdShadow - 1) arrives now.
  function automatic logic elm_spec_hit(input elm_spec_t m, input elm_ldc_t ldc);
    logic hit;
    hit = 1'b0;
    for (int unsigned p = 0; p < MaxAddrPipes; p++) begin
      hit |= m[p*LdShadow+LdShadow-1] & ldc[p];
    end
    return hit;
  endfunction

endpackage
