// elm_decode_slot: decode of one fetched instruction into a uop.
// Combines the integer/system decoder and the FP decoder, applies the privilege checks
// (MRET only in M; SRET illegal in U and in S with TSR; WFI illegal in U and in S with TW;
// SFENCE.VMA illegal in U and in S with TVM; FP instructions illegal while FS is Off) and
// turns the classes whose execution units are not built (FpuPresent, AmoPresent) into
// illegal-instruction uops. Exception priority: fetch fault, then illegal instruction, then
// ECALL (cause by privilege) and EBREAK. An exception uop has fu FuNone, iq IqNone and no
// registers: it enters the ROB complete and traps at the head. CSR address privilege and
// read-only writes are checked by the CSR file when the CSR uop executes.
// Latency: combinational. Handshake: none.
module elm_decode_slot
  import elm_pkg::*;
  import elm_isa_pkg::*;
(
    // The front-end state and the translation fields of the inputs are not used in decode.
    /* verilator lint_off UNUSEDSIGNAL */
    // Fetched instruction (RVC already expanded in instr)
    input  elm_fetch_instr_t instr_i,
    // Privilege state for the checks above
    input  elm_csr_ctrl_t    csr_ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Decoded uop (rename and dispatch fields zero)
    output elm_uop_t         uop_o
);

  // FpuPresent and AmoPresent (elm_pkg): the FP unit and the LR/SC/AMO path are not built
  // yet, so their instructions decode fully and are then raised as illegal instructions.

  // -----------------------------------------------------------------------------------------
  // Encoding decoders
  // -----------------------------------------------------------------------------------------
  elm_uop_t int_uop;
  logic     int_illegal;
  logic     is_amo;
  elm_uop_t fp_uop;
  logic     fp_illegal;
  logic     is_fp;

  elm_decode_int u_int (
      .instr_i  (instr_i.instr),
      .uop_o    (int_uop),
      .illegal_o(int_illegal),
      .is_amo_o (is_amo)
  );

  elm_decode_fp u_fp (
      .instr_i  (instr_i.instr),
      .frm_i    (csr_ctrl_i.frm),
      .uop_o    (fp_uop),
      .is_fp_o  (is_fp),
      .illegal_o(fp_illegal)
  );

  elm_uop_t dec_uop;
  logic     enc_illegal;

  assign dec_uop = is_fp ? fp_uop : int_uop;
  assign enc_illegal = is_fp ? fp_illegal : int_illegal;

  // -----------------------------------------------------------------------------------------
  // Privilege, FS and unit-presence checks
  // -----------------------------------------------------------------------------------------
  logic priv_illegal;
  logic fs_illegal;
  logic absent_illegal;
  logic illegal;

  always_comb begin
    case (dec_uop.sys)
      SysMret: priv_illegal = (csr_ctrl_i.priv != PrivM);
      SysSret: priv_illegal = (csr_ctrl_i.priv == PrivU) ||
          ((csr_ctrl_i.priv == PrivS) && csr_ctrl_i.tsr);
      SysWfi: priv_illegal = (csr_ctrl_i.priv == PrivU) ||
          ((csr_ctrl_i.priv == PrivS) && csr_ctrl_i.tw);
      SysSfence: priv_illegal = (csr_ctrl_i.priv == PrivU) ||
          ((csr_ctrl_i.priv == PrivS) && csr_ctrl_i.tvm);
      default: priv_illegal = 1'b0;
    endcase
  end

  assign fs_illegal = is_fp && (csr_ctrl_i.fs == 2'b00);
  assign absent_illegal = (is_fp && !FpuPresent) || (is_amo && !AmoPresent);
  assign illegal = enc_illegal || priv_illegal || fs_illegal || absent_illegal;

  // -----------------------------------------------------------------------------------------
  // Exception selection
  // -----------------------------------------------------------------------------------------
  logic       exc_valid;
  exc_cause_e exc_cause;
  logic       is_ecall;
  logic       is_ebreak;

  assign is_ecall = !illegal && (dec_uop.sys == SysEcall);
  assign is_ebreak = !illegal && (dec_uop.sys == SysEbreak);

  always_comb begin
    exc_valid = 1'b1;
    if (instr_i.fault) begin
      exc_cause = instr_i.fault_cause;
    end else if (illegal) begin
      exc_cause = ExcIllegalInstr;
    end else if (is_ecall) begin
      case (csr_ctrl_i.priv)
        PrivU:   exc_cause = ExcEcallU;
        PrivS:   exc_cause = ExcEcallS;
        default: exc_cause = ExcEcallM;
      endcase
    end else if (is_ebreak) begin
      exc_cause = ExcBreakpoint;
    end else begin
      exc_valid = 1'b0;
      exc_cause = ExcInstrMisaligned;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Output uop: fetch fields copied, decode fields or a clean exception uop
  // -----------------------------------------------------------------------------------------
  always_comb begin
    if (exc_valid) begin
      uop_o = '0;
      // ECALL and EBREAK keep their system class (serializing); a fault or an illegal
      // instruction is a plain exception uop
      if (!instr_i.fault && (is_ecall || is_ebreak)) begin
        uop_o.sys = dec_uop.sys;
        uop_o.serialize = 1'b1;
      end
      uop_o.exc_valid = 1'b1;
      uop_o.exc_cause = exc_cause;
      uop_o.exc_hi = instr_i.fault && instr_i.fault_hi;
    end else begin
      uop_o = dec_uop;
    end
    uop_o.pc = instr_i.pc;
    uop_o.raw = instr_i.raw;
    uop_o.is_rvc = instr_i.is_rvc;
    uop_o.pred_taken = instr_i.pred_taken;
    uop_o.pred_target = instr_i.pred_target;
    uop_o.rb_valid = instr_i.rb_valid;
    uop_o.rb_idx = instr_i.rb_idx;
  end

endmodule
