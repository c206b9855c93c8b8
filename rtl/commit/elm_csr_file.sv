// elm_csr_file: machine- and supervisor-level CSRs, privilege mode and interrupt pending state.
// Access from ALU0 for the uop at the ROB head, registered both ways: csr_rd_req_i (I1) is
// checked and read, and its read data and illegal flag are registered (csr_rsp_o, the next
// cycle); csr_req_i (registered by ALU0, two cycles after its read) performs a legal write at
// the end of its cycle unless block_wr_i (flush, trap or debug entry: the uop is killed).
// While a write is pending csr_rd_req_i carries its address (not valid), so a set or clear
// reads the current value; the write's legality is the registered flag of its read.
// Illegal: no such CSR, addr[9:8] above the current privilege, a write to a read-only CSR
// (addr[11:10] == 3), FP CSRs with mstatus.FS off, user counters without counteren, satp in
// S-mode with TVM.
// cmd_i (trap entry, MRET, SRET, accrued FP flags) from the trap controller takes effect at
// the end of its cycle; it never coincides with a CSR write (a CSR uop at the ROB head is not
// complete while it accesses the file).
// Sub-blocks: elm_counters, elm_pmp_csrs (PMP storage), elm_trap_csrs (tvec, epc, cause, tval).
// The custom safety CSRs 0x7C0-0x7CF are forwarded to the safety unit: read data comes back
// from safety_rdata_i for the same address, a legal write leaves on safety_wr_o.
// misa reports I, M, C, S and U, plus A, F, D with their units (FpuPresent, AmoPresent of
// elm_pkg); without the FP unit the FP CSRs do not exist. satp accepts MODE Bare and Sv39:
// a write with another MODE has no effect. mcause and scause keep every value written.
module elm_csr_file
  import elm_isa_pkg::*;
  import elm_pkg::*;
  import elm_commit_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication
) (
    // Clock and reset
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [63:0]        hart_id_i,
    // CSR access from ALU0: read request, registered response, write request
    input  elm_csr_req_t       csr_rd_req_i,
    output elm_csr_rsp_t       csr_rsp_o,
    input  elm_csr_req_t       csr_req_i,
    input  logic               block_wr_i,   // commit flush cycle: ignore the request's write
    // Commit side effects and events
    input  elm_commit_cmd_t    cmd_i,
    input  elm_commit_events_t events_i,
    input  elm_perf_events_t   perf_i,
    // Interrupt lines (synchronized), bus-error interrupt pulse and time
    input  elm_irq_t           irq_i,
    input  logic               bus_err_irq_i,
    input  logic [63:0]        time_i,
    // CSR state to the core and to the trap controller
    output elm_csr_ctrl_t      csr_ctrl_o,
    output elm_trap_csr_t      trap_csr_o,
    output elm_pmp_state_t     pmp_o,
    // Custom safety CSRs (forwarded to the safety unit)
    output elm_safety_csr_wr_t safety_wr_o,
    input  logic [63:0]        safety_rdata_i,
    // Debug Module data registers behind the data CSRs 0x7B4 / 0x7B5
    input  logic [1:0][63:0]   dm_data_i,
    output elm_dbg_data_wr_t dm_data_wr_o
);

  localparam int unsigned NumHpm = 8;
  // PMP grain 2^(PmpG+2) bytes: 4 KiB
  localparam int unsigned PmpG = 10;
  // Translation modes of satp: Bare and Sv39 (a write of another MODE has no effect).
  localparam logic SatpSv39Supported = 1'b1;
  localparam logic [1:0] MxlRv64 = 2'd2;
  localparam logic [1:0] FsOff = 2'd0;
  localparam logic [1:0] FsDirty = 2'd3;
  // misa extension bits: C (2), I (8), M (12), S (18), U (20); A (0), D (3) and F (5) when
  // their units are present
  localparam logic [25:0] MisaExt = 26'(1 << 2) | 26'(1 << 8) | 26'(1 << 12) | 26'(1 << 18) |
      26'(1 << 20) | (AmoPresent ? 26'(1 << 0) : 26'd0) |
      (FpuPresent ? (26'(1 << 3) | 26'(1 << 5)) : 26'd0);
  localparam logic [63:0] MisaValue = {MxlRv64, 36'd0, MisaExt};
  // Delegable exceptions: all synchronous causes except the misaligned fetch (0: cannot occur
  // with C), ECALL from M (11) and the reserved codes 10, 14, 16 and 17; 18 (software check)
  // is kept delegable although it never occurs, as on Spike.
  localparam logic [ExcW-1:0] MedelegMask = ExcW'(20'b1100_1011_0011_1111_1110);
  // Delegable interrupts: SSI, STI, SEI
  localparam logic [IrqW-1:0] MidelegMask = IrqW'((1 << 1) | (1 << 5) | (1 << 9));
  // Implemented interrupt enables: SSI, MSI, STI, MTI, SEI, MEI and the bus error (16)
  localparam logic [IrqW-1:0] MieMask = IrqW'((1 << 1) | (1 << 3) | (1 << 5) | (1 << 7) |
                                              (1 << 9) | (1 << 11) | (1 << 16));
  // Software-writable mip bits: SSIP, STIP, SEIP and the bus-error bit
  localparam logic [IrqW-1:0] MipSwMask = IrqW'((1 << 1) | (1 << 5) | (1 << 9) | (1 << 16));

  if (!elm_cfg_fits(Cfg)) begin : gen_chk_cfg
    $fatal(1, "elm_csr_file: configuration does not fit the shared struct widths");
  end

  typedef struct packed {
    logic       sie;
    logic       mie;
    logic       spie;
    logic       mpie;
    logic       spp;
    priv_e      mpp;
    logic [1:0] fs;
    logic       mprv;
    logic       sum;
    logic       mxr;
    logic       tvm;
    logic       tw;
    logic       tsr;
  } mstatus_t;

  // ---------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------
  priv_e            priv_q;
  priv_e            priv_d;
  mstatus_t         mstatus_q;
  mstatus_t         mstatus_d;
  logic [ExcW-1:0]  medeleg_q;
  logic [IrqW-1:0]  mideleg_q;
  logic [IrqW-1:0]  mie_q;
  logic [IrqW-1:0]  mip_sw_q;       // software-writable mip bits (and the bus-error bit)
  logic [IrqW-1:0]  mip_sw_d;

  // Trap setup and handling CSRs of M and S (elm_trap_csrs): its read port, and the trap
  // state the trap controller needs.
  logic             xtrap_hit;
  logic [63:0]      xtrap_rdata;
  logic [63:0]      mtvec_base;
  logic             mtvec_vec;
  logic [63:0]      stvec_base;
  logic             stvec_vec;
  logic [63:0]      mepc;
  logic [63:0]      sepc;

  logic [31:0]      mcounteren_q;
  logic [31:0]      scounteren_q;
  logic             menvcfg_fiom_q;
  logic             senvcfg_fiom_q;
  logic [3:0]       satp_mode_q;
  logic [15:0]      satp_asid_q;
  logic [43:0]      satp_ppn_q;
  logic [4:0]       fflags_q;
  logic [2:0]       frm_q;

  // ---------------------------------------------------------------------------------------
  // Views
  // ---------------------------------------------------------------------------------------
  logic [63:0]     mstatus_rd;
  logic [63:0]     sstatus_rd;
  logic [IrqW-1:0] mip_rd;
  logic [63:0]     sstatus_mask;

  always_comb begin
    mstatus_rd = '0;
    mstatus_rd[MstatusSie] = mstatus_q.sie;
    mstatus_rd[MstatusMie] = mstatus_q.mie;
    mstatus_rd[MstatusSpie] = mstatus_q.spie;
    mstatus_rd[MstatusMpie] = mstatus_q.mpie;
    mstatus_rd[MstatusSpp] = mstatus_q.spp;
    mstatus_rd[MstatusMppHi:MstatusMppLo] = mstatus_q.mpp;
    mstatus_rd[MstatusFsHi:MstatusFsLo] = mstatus_q.fs;
    mstatus_rd[MstatusMprv] = mstatus_q.mprv;
    mstatus_rd[MstatusSum] = mstatus_q.sum;
    mstatus_rd[MstatusMxr] = mstatus_q.mxr;
    mstatus_rd[MstatusTvm] = mstatus_q.tvm;
    mstatus_rd[MstatusTw] = mstatus_q.tw;
    mstatus_rd[MstatusTsr] = mstatus_q.tsr;
    mstatus_rd[MstatusUxlLo+:2] = MxlRv64;
    mstatus_rd[MstatusSxlLo+:2] = MxlRv64;
    mstatus_rd[MstatusSd] = (mstatus_q.fs == FsDirty);
  end

  // sstatus: SIE, SPIE, UBE, SPP, VS, FS, XS, SUM, MXR, UXL, SD
  assign sstatus_mask = 64'h8000_0003_000D_E762;
  assign sstatus_rd = mstatus_rd & sstatus_mask;

  // MEIP, MTIP, MSIP come from the lines; SEIP, STIP, SSIP are the software bits ORed with
  // the supervisor lines; bit 16 is the sticky bus-error bit.
  always_comb begin
    mip_rd = mip_sw_q;
    mip_rd[IrqMExt] = irq_i.m_ext;
    mip_rd[IrqMTimer] = irq_i.m_timer;
    mip_rd[IrqMSoft] = irq_i.m_soft;
    mip_rd[IrqSExt] = mip_sw_q[IrqSExt] || irq_i.s_ext;
    mip_rd[IrqSTimer] = mip_sw_q[IrqSTimer] || irq_i.s_timer;
    mip_rd[IrqSSoft] = mip_sw_q[IrqSSoft] || irq_i.s_soft;
  end

  // ---------------------------------------------------------------------------------------
  // Read and access check
  // ---------------------------------------------------------------------------------------
  logic [CsrAddrW-1:0] addr;        // read address (the write's while a write is pending)
  logic [CsrAddrW-1:0] waddr;
  logic [63:0]         rdata;
  logic [63:0]         rmw_old;     // old value for set and clear (software bits of mip/sip)
  logic                exists;
  logic                is_fp_csr;
  logic                is_user_cnt;
  logic                illegal;
  logic                cnt_hit;
  logic [63:0]         cnt_rdata;
  logic                pmp_hit;
  logic [63:0]         pmp_rdata;
  logic                dbg_hit;
  logic                trig_hit;
  logic [63:0]         trig_rdata;
  elm_trig_cfg_t [Cfg.DebugTriggers-1:0] trig_cfg;
  logic                dbg_illegal;
  logic [63:0]         dbg_rdata;
  elm_dbg_state_t      dbg;

  assign addr  = csr_rd_req_i.addr;
  assign waddr = csr_req_i.addr;

  always_comb begin
    exists = 1'b1;
    rdata  = '0;
    unique case (addr)
      CsrFflags:     rdata = {59'd0, fflags_q};
      CsrFrm:        rdata = {61'd0, frm_q};
      CsrFcsr:       rdata = {56'd0, frm_q, fflags_q};
      CsrSstatus:    rdata = sstatus_rd;
      CsrSie:        rdata = 64'(mie_q & mideleg_q);
      CsrScounteren: rdata = {32'd0, scounteren_q};
      CsrSenvcfg:    rdata = {63'd0, senvcfg_fiom_q};
      CsrSip:        rdata = 64'(mip_rd & mideleg_q);
      CsrSatp:       rdata = {satp_mode_q, satp_asid_q, satp_ppn_q};
      CsrMstatus:    rdata = mstatus_rd;
      CsrMisa:       rdata = MisaValue;
      CsrMedeleg:    rdata = 64'(medeleg_q);
      CsrMideleg:    rdata = 64'(mideleg_q);
      CsrMie:        rdata = 64'(mie_q);
      CsrMcounteren: rdata = {32'd0, mcounteren_q};
      CsrMenvcfg:    rdata = {63'd0, menvcfg_fiom_q};
      CsrMip:        rdata = 64'(mip_rd);
      CsrMvendorid:  rdata = Cfg.MvendorId;
      CsrMarchid:    rdata = Cfg.MarchId;
      CsrMimpid:     rdata = Cfg.MimpId;
      CsrMhartid:    rdata = hart_id_i;
      CsrMconfigptr: rdata = '0;
      default: begin
        if (xtrap_hit) begin
          rdata = xtrap_rdata;
        end else if (cnt_hit) begin
          rdata = cnt_rdata;
        end else if (pmp_hit) begin
          rdata = pmp_rdata;
        end else if (dbg_hit) begin
          rdata = dbg_rdata;
        end else if (trig_hit) begin
          rdata = trig_rdata;
        end else if (addr[CsrAddrW-1:SafetyCsrOffW] == SafetyCsrBase[11:SafetyCsrOffW]) begin
          rdata = safety_rdata_i;
        end else begin
          exists = 1'b0;
        end
      end
    endcase
  end

  assign is_fp_csr   = (addr == CsrFflags) || (addr == CsrFrm) || (addr == CsrFcsr);
  assign is_user_cnt = (addr[11:5] == 7'(12'hC00 >> 5));

  always_comb begin
    illegal = !exists;
    // addr[9:8] is the lowest privilege allowed to access the CSR
    if (addr[9:8] > priv_q) begin
      illegal = 1'b1;
    end
    if ((addr[11:10] == 2'b11) && csr_rd_req_i.write) begin
      illegal = 1'b1;
    end
    // Without an FP unit the FP CSRs do not exist; with one they need mstatus.FS on.
    if (is_fp_csr && (!FpuPresent || (mstatus_q.fs == FsOff))) begin
      illegal = 1'b1;
    end
    if (is_user_cnt && (priv_q != PrivM) && !mcounteren_q[addr[4:0]]) begin
      illegal = 1'b1;
    end
    if (is_user_cnt && (priv_q == PrivU) && !scounteren_q[addr[4:0]]) begin
      illegal = 1'b1;
    end
    if ((addr == CsrSatp) && (priv_q == PrivS) && mstatus_q.tvm) begin
      illegal = 1'b1;
    end
    // The debug CSRs exist in debug mode only.
    if (dbg_hit && dbg_illegal) begin
      illegal = 1'b1;
    end
  end

  // An SFENCE.VMA request accesses no CSR: it reads zero and is never illegal here (decode
  // has checked its privilege). The response register holds until the next read request, so
  // it still gives the legality of the uop's write two cycles after the read.
  elm_csr_rsp_t rsp_q;

  always_ff @(posedge clk_i) begin
    if (csr_rd_req_i.valid) begin
      rsp_q.rdata   <= csr_rd_req_i.sfence ? '0 : rdata;
      rsp_q.illegal <= illegal && !csr_rd_req_i.sfence;
    end
  end

  assign csr_rsp_o = rsp_q;

  // ---------------------------------------------------------------------------------------
  // Write value
  // ---------------------------------------------------------------------------------------
  logic        we;
  logic [63:0] wval;

  always_comb begin
    rmw_old = rdata;
    if (addr == CsrMip) begin
      rmw_old = 64'(mip_sw_q);
    end else if (addr == CsrSip) begin
      rmw_old = 64'(mip_sw_q & mideleg_q);
    end
  end

  always_comb begin
    unique case (csr_req_i.op)
      CsrRs:   wval = rmw_old | csr_req_i.wdata;
      CsrRc:   wval = rmw_old & ~csr_req_i.wdata;
      default: wval = csr_req_i.wdata;
    endcase
  end

  assign we = csr_req_i.valid && csr_req_i.write && !rsp_q.illegal && !block_wr_i;

  assign safety_wr_o.valid = we &&
      (waddr[CsrAddrW-1:SafetyCsrOffW] == SafetyCsrBase[11:SafetyCsrOffW]);
  assign safety_wr_o.off   = waddr[SafetyCsrOffW-1:0];
  assign safety_wr_o.wdata = wval;

  function automatic logic wr(csr_addr_e a);
    return we && (waddr == a);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Privilege and mstatus: CSR write, then trap entry or return, then FP dirty
  // ---------------------------------------------------------------------------------------
  // MPP is WARL over M, S and U; the reserved value 2 becomes U.
  function automatic priv_e legal_priv(logic [1:0] p);
    return (p == 2'b10) ? PrivU : priv_e'(p);
  endfunction

  always_comb begin
    mstatus_d = mstatus_q;
    priv_d    = priv_q;
    if (wr(CsrMstatus)) begin
      mstatus_d.sie  = wval[MstatusSie];
      mstatus_d.mie  = wval[MstatusMie];
      mstatus_d.spie = wval[MstatusSpie];
      mstatus_d.mpie = wval[MstatusMpie];
      mstatus_d.spp  = wval[MstatusSpp];
      mstatus_d.mpp  = legal_priv(wval[MstatusMppHi:MstatusMppLo]);
      mstatus_d.fs   = wval[MstatusFsHi:MstatusFsLo];
      mstatus_d.mprv = wval[MstatusMprv];
      mstatus_d.sum  = wval[MstatusSum];
      mstatus_d.mxr  = wval[MstatusMxr];
      mstatus_d.tvm  = wval[MstatusTvm];
      mstatus_d.tw   = wval[MstatusTw];
      mstatus_d.tsr  = wval[MstatusTsr];
    end else if (wr(CsrSstatus)) begin
      mstatus_d.sie  = wval[MstatusSie];
      mstatus_d.spie = wval[MstatusSpie];
      mstatus_d.spp  = wval[MstatusSpp];
      mstatus_d.fs   = wval[MstatusFsHi:MstatusFsLo];
      mstatus_d.sum  = wval[MstatusSum];
      mstatus_d.mxr  = wval[MstatusMxr];
    end
    if (cmd_i.trap && cmd_i.to_s) begin
      mstatus_d.spie = mstatus_q.sie;
      mstatus_d.sie  = 1'b0;
      mstatus_d.spp  = priv_q[0];
      priv_d         = PrivS;
    end else if (cmd_i.trap) begin
      mstatus_d.mpie = mstatus_q.mie;
      mstatus_d.mie  = 1'b0;
      mstatus_d.mpp  = priv_q;
      priv_d         = PrivM;
    end else if (cmd_i.mret) begin
      priv_d         = mstatus_q.mpp;
      mstatus_d.mie  = mstatus_q.mpie;
      mstatus_d.mpie = 1'b1;
      mstatus_d.mpp  = PrivU;
      if (mstatus_q.mpp != PrivM) begin
        mstatus_d.mprv = 1'b0;
      end
    end else if (cmd_i.sret) begin
      priv_d         = mstatus_q.spp ? PrivS : PrivU;
      mstatus_d.sie  = mstatus_q.spie;
      mstatus_d.spie = 1'b1;
      mstatus_d.spp  = 1'b0;
      mstatus_d.mprv = 1'b0;
    end else if (cmd_i.dbg_enter) begin
      // Debug mode runs in M; dcsr.prv keeps the mode to return to.
      priv_d = PrivM;
    end else if (cmd_i.dret) begin
      priv_d = dbg.prv;
      if (dbg.prv != PrivM) begin
        mstatus_d.mprv = 1'b0;
      end
    end
    // Any write of FP state marks it dirty
    if (FpuPresent && (cmd_i.fp_dirty || wr(CsrFflags) || wr(CsrFrm) || wr(CsrFcsr))) begin
      mstatus_d.fs = FsDirty;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Interrupt pending bits: the bus-error pulse wins over a clear by software
  // ---------------------------------------------------------------------------------------
  always_comb begin
    mip_sw_d = mip_sw_q;
    if (wr(CsrMip)) begin
      mip_sw_d = IrqW'(wval) & MipSwMask;
    end else if (wr(CsrSip) && mideleg_q[IrqSSoft]) begin
      mip_sw_d[IrqSSoft] = wval[int'(IrqSSoft)];
    end
    if (bus_err_irq_i) begin
      mip_sw_d[IrqBusErr] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Registers with reset: privilege, status, enables, delegation, counter enables
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priv_q         <= PrivM;
      mstatus_q      <= '0;
      medeleg_q      <= '0;
      mideleg_q      <= '0;
      mie_q          <= '0;
      mip_sw_q       <= '0;
      mcounteren_q   <= '0;
      scounteren_q   <= '0;
      menvcfg_fiom_q <= 1'b0;
      senvcfg_fiom_q <= 1'b0;
      satp_mode_q    <= SatpModeBare;
      satp_asid_q    <= '0;
      satp_ppn_q     <= '0;
      fflags_q       <= '0;
      frm_q          <= '0;
    end else begin
      priv_q    <= priv_d;
      mstatus_q <= mstatus_d;
      mip_sw_q  <= mip_sw_d;
      if (wr(CsrMedeleg)) medeleg_q <= ExcW'(wval) & MedelegMask;
      if (wr(CsrMideleg)) mideleg_q <= IrqW'(wval) & MidelegMask;
      if (wr(CsrMie)) begin
        mie_q <= IrqW'(wval) & MieMask;
      end else if (wr(CsrSie)) begin
        mie_q <= (mie_q & ~mideleg_q) | (IrqW'(wval) & mideleg_q);
      end
      if (wr(CsrMcounteren)) mcounteren_q <= wval[31:0];
      if (wr(CsrScounteren)) scounteren_q <= wval[31:0];
      if (wr(CsrMenvcfg)) menvcfg_fiom_q <= wval[0];
      if (wr(CsrSenvcfg)) senvcfg_fiom_q <= wval[0];
      // An unsupported MODE makes the whole write have no effect
      if (wr(
              CsrSatp
          ) && ((wval[63:60] == SatpModeBare) ||
                (SatpSv39Supported && (wval[63:60] == SatpModeSv39)))) begin
        satp_mode_q <= wval[63:60];
        satp_asid_q <= wval[59:44];
        satp_ppn_q  <= wval[43:0];
      end
      if (wr(CsrFflags)) begin
        fflags_q <= wval[4:0] | cmd_i.fflags;
      end else if (wr(CsrFcsr)) begin
        fflags_q <= wval[4:0] | cmd_i.fflags;
      end else begin
        fflags_q <= fflags_q | cmd_i.fflags;
      end
      if (wr(CsrFrm)) begin
        frm_q <= wval[2:0];
      end else if (wr(CsrFcsr)) begin
        frm_q <= wval[7:5];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Trap setup and handling CSRs
  // ---------------------------------------------------------------------------------------
  elm_trap_csrs u_trap_csrs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .raddr_i     (addr),
      .hit_o       (xtrap_hit),
      .rdata_o     (xtrap_rdata),
      .we_i        (we),
      .waddr_i     (waddr),
      .wdata_i     (wval),
      .cmd_i       (cmd_i),
      .mtvec_base_o(mtvec_base),
      .mtvec_vec_o (mtvec_vec),
      .stvec_base_o(stvec_base),
      .stvec_vec_o (stvec_vec),
      .mepc_o      (mepc),
      .sepc_o      (sepc)
  );

  // The request's ROB index is not needed (a CSR request always belongs to the head uop);
  // read has no side effect here.
  logic unused_bits;
  assign unused_bits = ^{csr_req_i.rob_idx, csr_req_i.read, cmd_i.trig_hit,
                        csr_req_i.sfence, csr_req_i.sfence_by_addr, csr_req_i.sfence_by_asid,
                        csr_req_i.sfence_asid, csr_rd_req_i.op, csr_rd_req_i.wdata,
                        csr_rd_req_i.read, csr_rd_req_i.rob_idx, csr_rd_req_i.sfence_by_addr,
                        csr_rd_req_i.sfence_by_asid, csr_rd_req_i.sfence_asid};

  // ---------------------------------------------------------------------------------------
  // Counters and PMP
  // ---------------------------------------------------------------------------------------
  // Counters stop in debug mode with dcsr.stopcount; registered like the commit events, so
  // that the events of the DRET's cycle (still in debug mode) are not counted either.
  logic cnt_stop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_stop_q <= 1'b0;
    end else begin
      cnt_stop_q <= dbg.dmode && dbg.stopcount;
    end
  end

  elm_dbg_csrs u_dbg (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .addr_i      (addr),
      .hit_o       (dbg_hit),
      .illegal_o   (dbg_illegal),
      .rdata_o     (dbg_rdata),
      .we_i        (we),
      .wdata_i     (wval),
      .cmd_i       (cmd_i),
      .priv_i      (priv_q),
      .state_o     (dbg),
      .dm_data_i   (dm_data_i),
      .dm_data_wr_o(dm_data_wr_o)
  );

  logic tc_mte;  // tcontrol.mte (0 without tcontrol)

  elm_trig_csrs #(
      .NumTrig (Cfg.DebugTriggers),
      .Tcontrol(Cfg.Tcontrol)
  ) u_trig (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .addr_i   (addr),
      .hit_o    (trig_hit),
      .rdata_o  (trig_rdata),
      .we_i     (we),
      .wdata_i  (wval),
      .dmode_i  (dbg.dmode),
      .cfg_o    (trig_cfg),
      .hit_set_i(cmd_i.trig_hit[Cfg.DebugTriggers-1:0]),
      .ic_step_i(cmd_i.icount_step),
      .ic_en_i  (cmd_i.icount_en[Cfg.DebugTriggers-1:0]),
      .trap_m_i (cmd_i.trap && !cmd_i.to_s),
      .mret_i   (cmd_i.mret),
      .mte_o    (tc_mte)
  );

  elm_counters #(
      .NumHpm(NumHpm)
  ) u_counters (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .stop_i  (cnt_stop_q),
      .events_i(events_i),
      .perf_i  (perf_i),
      .time_i  (time_i),
      .raddr_i (addr),
      .hit_o   (cnt_hit),
      .rdata_o (cnt_rdata),
      .we_i    (we),
      .waddr_i (waddr),
      .wdata_i (wval)
  );

  elm_pmp_csrs #(
      .Regions(Cfg.PmpRegions),
      .G      (PmpG)
  ) u_pmp (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .raddr_i(addr),
      .hit_o  (pmp_hit),
      .rdata_o(pmp_rdata),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wval),
      .pmp_o  (pmp_o)
  );

  // ---------------------------------------------------------------------------------------
  // Broadcast
  // ---------------------------------------------------------------------------------------
  always_comb begin
    csr_ctrl_o.priv      = priv_q;
    // dcsr.mprven 0: MPRV is ignored in debug mode
    csr_ctrl_o.mprv      = mstatus_q.mprv && (!dbg.dmode || dbg.mprven);
    csr_ctrl_o.mpp       = mstatus_q.mpp;
    csr_ctrl_o.sum       = mstatus_q.sum;
    csr_ctrl_o.mxr       = mstatus_q.mxr;
    csr_ctrl_o.tvm       = mstatus_q.tvm;
    csr_ctrl_o.tw        = mstatus_q.tw;
    csr_ctrl_o.tsr       = mstatus_q.tsr;
    csr_ctrl_o.fs        = mstatus_q.fs;
    csr_ctrl_o.frm       = frm_q;
    csr_ctrl_o.satp_mode = satp_mode_q;
    csr_ctrl_o.satp_asid = satp_asid_q;
    csr_ctrl_o.satp_ppn  = satp_ppn_q;
  end

  always_comb begin
    trap_csr_o.priv       = priv_q;
    trap_csr_o.mie        = mstatus_q.mie;
    trap_csr_o.sie        = mstatus_q.sie;
    trap_csr_o.tw         = mstatus_q.tw;
    trap_csr_o.tsr        = mstatus_q.tsr;
    trap_csr_o.tvm        = mstatus_q.tvm;
    trap_csr_o.medeleg    = medeleg_q;
    trap_csr_o.mideleg    = mideleg_q;
    trap_csr_o.irq_pend   = mip_rd & mie_q;
    trap_csr_o.fetch_sv39 = (satp_mode_q == SatpModeSv39);
    trap_csr_o.mtvec_base = mtvec_base;
    trap_csr_o.mtvec_vec  = mtvec_vec;
    trap_csr_o.stvec_base = stvec_base;
    trap_csr_o.stvec_vec  = stvec_vec;
    trap_csr_o.mepc       = mepc;
    trap_csr_o.sepc       = sepc;
    trap_csr_o.dbg        = dbg;
    trap_csr_o.trig       = '0;
    trap_csr_o.trig[Cfg.DebugTriggers-1:0] = trig_cfg;
    // M-mode rule of action-0 triggers: tcontrol.mte where it is built, else mstatus.MIE
    trap_csr_o.trig_m_en  = Cfg.Tcontrol ? tc_mte : mstatus_q.mie;
  end

`ifndef SYNTHESIS
  // The debug and trigger CSRs decode one address for read and write, and the read-modify-
  // write reads through the read port: a write comes with its own address on it.
  a_write_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_req_i.valid |-> !csr_rd_req_i.valid && (addr == waddr))
  else $error("elm_csr_file: CSR write without its address on the read port");

  a_no_write_with_trap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      we |-> !(cmd_i.trap || cmd_i.mret || cmd_i.sret || cmd_i.dbg_enter || cmd_i.dret))
  else $error("elm_csr_file: CSR write in the cycle of a trap or return");

  a_one_cmd :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {cmd_i.trap, cmd_i.mret, cmd_i.sret, cmd_i.dbg_enter, cmd_i.dret}
  ))
  else $error("elm_csr_file: more than one of trap, mret, sret");
`endif

endmodule
