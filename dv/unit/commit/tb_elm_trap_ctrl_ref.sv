// tb_elm_trap_ctrl_ref: reference model of the trap controller for tb_elm_trap_ctrl, written
// from the commit chapter (retirement, interrupts, "Targets beyond the pc width") and the debug
// chapter (run control, single step) of this repository's specification, and the RISC-V Debug
// Specification (dcsr.step, DRET, dcsr.cause priorities). It covers the stimulus of the bench:
// plain instructions, JALR with the exu's far-target mark, fetch faults, ECALL, MRET, SRET, DRET
// (fed in debug mode), halt requests, halt on reset and interrupts; no CSR requests, triggers,
// device accesses, fences or WFI. It also holds the minimal CSR file of the bench (privilege,
// mstatus interrupt enables and previous modes, trap CSRs, dcsr and dpc with the whole address,
// bit 0 not stored). predict() gives the decision of a cycle from the driven inputs; commit()
// applies it at the end of the cycle, as the CSR file does.
package tb_elm_trap_ctrl_ref_pkg;
  import elm_isa_pkg::*;
  import elm_pkg::*;
  import elm_commit_pkg::*;

  // Expected decision of one cycle
  typedef struct {
    int unsigned    retire;      // instructions retired (rob_retire_cnt_o)
    bit             trap;
    bit             irq;
    bit             to_s;
    logic [4:0]     cause;
    logic [63:0]    tval;
    logic [63:0]    epc;
    bit             mret;
    bit             sret;
    bit             dret;
    bit             dbg_enter;
    elm_dbg_cause_e dbg_cause;
    bit             flush;       // a flush follows in the next cycle
    logic [63:0]    flush_pc;    // its whole address
    bit             far;         // the next pc does not fit: fetch held, its fault pending
    bit             window;      // the decision after the flush cycle of a far next pc
    bit             halt_pend;   // a reason to halt is pending in that decision
  } tb_trap_exp_t;

  // Interrupt priority within a level (commit chapter, Interrupts)
  localparam int unsigned NumPrio = 7;
  localparam int unsigned IrqOrder[NumPrio] = '{11, 3, 7, 9, 1, 5, 16};

  function automatic bit pc_fits(logic [63:0] a);
    return (a[63:PcW-1] == '0) || (a[63:PcW-1] == '1);
  endfunction

  class tb_elm_trap_ctrl_ref;
    int unsigned width;  // CommitWidth

    // CSR file
    priv_e           priv;
    bit              mie;
    bit              mpie;
    bit              sie;
    bit              spie;
    priv_e           mpp;
    priv_e           spp;
    logic [63:0]     mepc;
    logic [63:0]     sepc;
    logic [4:0]      mcause;
    logic [4:0]      scause;
    bit              mcause_irq;
    bit              scause_irq;
    logic [63:0]     mtval;
    logic [63:0]     stval;
    logic [63:0]     mtvec;
    bit              mtvec_vec;
    logic [63:0]     stvec;
    bit              stvec_vec;
    logic [ExcW-1:0] medeleg;
    logic [IrqW-1:0] mideleg;
    logic [IrqW-1:0] irq_pend;
    bit              fetch_sv39;
    // Debug CSRs
    bit              dmode;
    priv_e           dprv;
    bit              step;
    bit              stepie;
    logic [63:0]     dpc;
    elm_dbg_cause_e  dcause;

    // Controller state
    bit              flush_cycle;  // the previous cycle decided a flush
    bit              tgt_pend;     // a far next pc: fetch held, its fault pending
    logic [63:0]     tgt;
    bit              step_armed;
    bit              step_done;
    // Registered interrupt candidate (from the previous cycle's CSR state)
    bit              cand_valid;
    bit              cand_to_s;
    logic [4:0]      cand_cause;

    function new(int unsigned w);
      width = w;
      reset();
    endfunction

    function void reset();
      priv        = PrivM;
      mie         = 1'b0;
      mpie        = 1'b0;
      sie         = 1'b0;
      spie        = 1'b0;
      mpp         = PrivU;
      spp         = PrivU;
      mepc        = '0;
      sepc        = '0;
      mcause      = '0;
      scause      = '0;
      mcause_irq  = 1'b0;
      scause_irq  = 1'b0;
      mtval       = '0;
      stval       = '0;
      mtvec       = 64'h0000_0000_8000_4000;
      mtvec_vec   = 1'b0;
      stvec       = 64'h0000_0000_8000_6000;
      stvec_vec   = 1'b0;
      medeleg     = '0;
      mideleg     = '0;
      irq_pend    = '0;
      fetch_sv39  = 1'b0;
      dmode       = 1'b0;
      dprv        = PrivM;
      step        = 1'b0;
      stepie      = 1'b0;
      dpc         = '0;
      dcause      = DbgCauseNone;
      flush_cycle = 1'b0;
      tgt_pend    = 1'b0;
      tgt         = '0;
      step_armed  = 1'b0;
      step_done   = 1'b0;
      cand_valid  = 1'b0;
      cand_to_s   = 1'b0;
      cand_cause  = '0;
    endfunction

    // The CSR state as the trap controller sees it; dpc in the width of the port's field
    // (the whole address from bit 0, or from bit 1 when the field has 63 bits).
    function elm_trap_csr_t csr();
      elm_trap_csr_t c;
      localparam int unsigned DpcW = $bits(c.dbg.dpc);
      localparam int unsigned DpcLsb = (DpcW == 63) ? 1 : 0;
      c            = '0;
      c.priv       = priv;
      c.mie        = mie;
      c.sie        = sie;
      c.medeleg    = medeleg;
      c.mideleg    = mideleg;
      c.irq_pend   = irq_pend;
      c.fetch_sv39 = fetch_sv39;
      c.mtvec_base = mtvec;
      c.mtvec_vec  = mtvec_vec;
      c.stvec_base = stvec;
      c.stvec_vec  = stvec_vec;
      c.mepc       = mepc;
      c.sepc       = sepc;
      c.dbg.dmode  = dmode;
      c.dbg.prv    = dprv;
      c.dbg.step   = step;
      c.dbg.stepie = stepie;
      c.dbg.dpc    = DpcW'(dpc >> DpcLsb);
      return c;
    endfunction

    // Interrupt selection from the current CSR state: M-level (not delegated) first, enabled
    // below M or with mstatus.MIE; delegated ones below S or in S with mstatus.SIE.
    function void irq_select(output bit v, output bit to_s, output logic [4:0] cause);
      bit m_en;
      bit s_en;
      v     = 1'b0;
      to_s  = 1'b0;
      cause = '0;
      m_en  = (priv != PrivM) || mie;
      s_en  = (priv == PrivU) || ((priv == PrivS) && sie);
      for (int i = 0; i < NumPrio; i++) begin
        if (!v && m_en && irq_pend[IrqOrder[i]] && !mideleg[IrqOrder[i]]) begin
          v     = 1'b1;
          cause = 5'(IrqOrder[i]);
        end
      end
      for (int i = 0; i < NumPrio; i++) begin
        if (!v && s_en && irq_pend[IrqOrder[i]] && mideleg[IrqOrder[i]]) begin
          v     = 1'b1;
          to_s  = 1'b1;
          cause = 5'(IrqOrder[i]);
        end
      end
    endfunction

    // Trap vector: the tvec base of the mode entered, plus 4 * cause for a vectored interrupt
    function logic [63:0] vector(bit irq, bit to_s, logic [4:0] cause);
      logic [63:0] base;
      bit          vec;
      base = to_s ? stvec : mtvec;
      vec  = to_s ? stvec_vec : mtvec_vec;
      return base + ((irq && vec) ? {57'd0, cause, 2'd0} : 64'd0);
    endfunction

    // Trap of the current cycle: delegation, vector and flush
    function void set_trap(ref tb_trap_exp_t e, input bit irq, input bit to_s,
                           input logic [4:0] cause, input logic [63:0] tval,
                           input logic [63:0] epc);
      logic [63:0] v;
      e.trap  = 1'b1;
      e.irq   = irq;
      e.to_s  = irq ? to_s : ((priv != PrivM) && medeleg[cause]);
      e.cause = cause;
      e.tval  = irq ? 64'd0 : tval;
      e.epc   = epc;
      v       = vector(irq, e.to_s, cause);
      e.flush = 1'b1;
      e.flush_pc = v;
      e.far   = !pc_fits(v);
    endfunction

    function void set_dbg_enter(ref tb_trap_exp_t e, input bit halt, input bit reset_halt,
                                input logic [63:0] epc);
      e.dbg_enter = 1'b1;
      e.dbg_cause = reset_halt ? DbgCauseResethalt : (halt ? DbgCauseHaltreq : DbgCauseStep);
      e.epc       = epc;
      e.flush     = 1'b1;
      e.flush_pc  = {{(64 - PcW) {1'b0}}, DbgFeedPc};
    endfunction

    function bit is_dret(elm_rob_entry_t h);
      return (h.sys == SysMret) && (h.raw == InstrDret);
    endfunction

    // A JALR marked by the exu: instruction access fault whose tval (its target) does not fit
    function bit is_jalr_far(elm_rob_entry_t h);
      return h.exc_valid && (h.exc_cause == ExcInstrAccess) && !pc_fits(h.tval);
    endfunction

    function bit plain(elm_rob_entry_t h);
      return !h.exc_valid && (h.sys == SysNone) && !h.serialize && !h.flush_after && !h.refetch;
    endfunction

    // Decision of the cycle. npc: the pc of the next instruction to retire when the ROB is
    // empty (the bench's fetch pc).
    function tb_trap_exp_t predict(elm_rob_entry_t h[], bit hv[], bit halt, bit reset_halt,
                                   logic [63:0] npc);
      tb_trap_exp_t e;
      bit           halt_pend;
      bit           irq_mask;
      logic [4:0]   c;
      e = '{dbg_cause: DbgCauseNone, default: '0};
      halt_pend = !dmode && (halt || reset_halt || step_done);
      irq_mask  = step_armed && !stepie;
      if (flush_cycle) begin
        return e;  // no decision in the flush cycle
      end
      if (tgt_pend) begin
        // After the flush cycle of a far next pc: a reason to halt enters debug mode with
        // dpc = the whole address; else an interrupt, else the fetch fault.
        e.window    = 1'b1;
        e.halt_pend = halt_pend;
        if (halt_pend) begin
          set_dbg_enter(e, halt, reset_halt, tgt);
        end else if (cand_valid && !irq_mask) begin
          set_trap(e, 1'b1, cand_to_s, cand_cause, 64'd0, tgt);
        end else begin
          c = ((priv != PrivM) && fetch_sv39) ? 5'(ExcInstrPage) : 5'(ExcInstrAccess);
          set_trap(e, 1'b0, 1'b0, c, tgt, tgt);
        end
        return e;
      end
      if (dmode) begin
        // Fed instructions: DRET returns to dpc, others retire
        if (hv[0] && h[0].complete) begin
          e.retire = 1;
          if (is_dret(h[0])) begin
            e.dret     = 1'b1;
            e.flush    = 1'b1;
            e.flush_pc = dpc;
            e.far      = !pc_fits(dpc);
          end
        end
        return e;
      end
      if (halt_pend) begin
        set_dbg_enter(e, halt, reset_halt, elm_pc_sext(hv[0] ? h[0].pc : npc[PcW-1:0]));
        return e;
      end
      if (cand_valid && hv[0] && !irq_mask) begin
        set_trap(e, 1'b1, cand_to_s, cand_cause, 64'd0, elm_pc_sext(h[0].pc));
        return e;
      end
      if (!hv[0] || !h[0].complete) begin
        return e;
      end
      if (is_jalr_far(h[0])) begin
        e.retire   = 1;
        e.flush    = 1'b1;
        e.flush_pc = h[0].tval;
        e.far      = 1'b1;
      end else if (h[0].exc_valid) begin
        set_trap(e, 1'b0, 1'b0, 5'(h[0].exc_cause), h[0].tval, elm_pc_sext(h[0].pc));
      end else if (h[0].sys == SysEcall) begin
        set_trap(e, 1'b0, 1'b0, 5'(ExcEcallU) + {3'd0, priv}, 64'd0, elm_pc_sext(h[0].pc));
      end else if (h[0].sys == SysMret) begin
        // MRET in M (the bench issues no illegal return)
        e.retire   = 1;
        e.mret     = 1'b1;
        e.flush    = 1'b1;
        e.flush_pc = mepc;
        e.far      = !pc_fits(mepc);
      end else if (h[0].sys == SysSret) begin
        e.retire   = 1;
        e.sret     = 1'b1;
        e.flush    = 1'b1;
        e.flush_pc = sepc;
        e.far      = !pc_fits(sepc);
      end else begin
        // The complete plain prefix of the head slots; one while stepping
        for (int k = 0; k < int'(width); k++) begin
          if (e.retire == k && hv[k] && h[k].complete && plain(h[k])) begin
            e.retire = k + 1;
          end
        end
        if (step_armed && (e.retire > 1)) begin
          e.retire = 1;
        end
      end
      return e;
    endfunction

    // End of the cycle: the CSR file applies the decision, the controller state advances.
    function void commit(tb_trap_exp_t e);
      bit         nv;
      bit         nts;
      logic [4:0] nc;
      irq_select(nv, nts, nc);  // registered from the state of this cycle
      if (e.dret) begin
        step_armed = step;
        step_done  = 1'b0;
      end else if (step_armed && ((e.retire != 0) || e.trap)) begin
        step_armed = 1'b0;
        step_done  = 1'b1;
      end
      if (e.trap) begin
        if (e.to_s) begin
          sepc       = e.epc;
          scause     = e.cause;
          scause_irq = e.irq;
          stval      = e.tval;
          spp        = (priv == PrivU) ? PrivU : PrivS;
          spie       = sie;
          sie        = 1'b0;
          priv       = PrivS;
        end else begin
          mepc       = e.epc;
          mcause     = e.cause;
          mcause_irq = e.irq;
          mtval      = e.tval;
          mpp        = priv;
          mpie       = mie;
          mie        = 1'b0;
          priv       = PrivM;
        end
      end
      if (e.mret) begin
        priv = mpp;
        mie  = mpie;
        mpie = 1'b1;
        mpp  = PrivU;
      end
      if (e.sret) begin
        priv = spp;
        sie  = spie;
        spie = 1'b1;
        spp  = PrivU;
      end
      if (e.dbg_enter) begin
        dprv       = priv;
        priv       = PrivM;
        dpc        = e.epc & ~64'd1;
        dcause     = e.dbg_cause;
        dmode      = 1'b1;
        step_armed = 1'b0;
        step_done  = 1'b0;
      end
      if (e.dret) begin
        priv  = dprv;
        dmode = 1'b0;
      end
      if (e.window) begin
        tgt_pend = 1'b0;
      end
      if (e.far) begin
        tgt_pend = 1'b1;
        tgt      = e.flush_pc;
      end
      flush_cycle = e.flush;
      cand_valid  = nv;
      cand_to_s   = nts;
      cand_cause  = nc;
    endfunction
  endclass

endpackage
