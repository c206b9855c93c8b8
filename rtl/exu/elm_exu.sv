// elm_exu: integer execution: register read (I1), bypass and execute (E1), write-back.
// I1: the issue packets read elm_int_regfile (writes of the cycle are forwarded). E1: the
// operands are bypassed from every result bus of the cycle (elm_exu_bypass: the ports'
// write-back registers by tag, the load pipes' ld_wb_i by a select registered in I1), then
// ALU0 (ALU, branches, JAL/JALR, CSR access), ALU1 (ALU), the three-stage multiplier and the
// radix-4 divider on the last port (port 0 with one ALU) execute. The port's write-back
// register (elm_exu_wb) is the result bus of the next cycle: it writes the register file,
// bypasses to E1 and completes the uop in the ROB. Branches resolve in E1 (elm_exu_branch);
// br_update_o is registered and sent in the next cycle. CSR access (elm_exu_csr): read request
// in I1, its registered response in E1, the write request registered in E1 (E2 in the CSR
// file). Register-file ECC flags count in the consumer stage (elm_exu_ecc). Address pipes and
// store data leave after I1 (elm_exu_mem, M0, bases bypassed). A uop is dropped in any stage
// when br_update_o kills it (the LSU kills M0 itself), on flush_i, or when its load speculation
// is cancelled (registered ld_cancel_i, mask of age three); bypasses take unkilled valids.
// FP side: FP-to-integer results share the divider's write slot (elm_exu_wb, grants in
// consecutive cycles allowed); the FP side reads the integer file through one more read port
// and sees the result buses (int_bus_o); fp_std_data_i replaces the data of an FP store.
// Latency: I1 one cycle, ALU and CSR result on the bus one cycle after E1, multiply three
// after E1, divide after the granted slot. Handshake: divider slot via div_wb_req_o/gnt_i.
module elm_exu
  import elm_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication,
    localparam int unsigned SpecW = LdShadow * Cfg.NumAddrPipes  // load-speculation mask width
) (
    // Clock and reset
    input  logic                                    clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Issue packets from elm_issue: ports defined with elm_issue
    // Load results, wakeups (M0: the early select of the load bypass) and cancels from the LSU
    input  elm_wb_t         [Cfg.NumAddrPipes-1:0]  ld_wb_i,
    input  elm_wakeup_t     [Cfg.NumAddrPipes-1:0]  ld_wakeup_i,
    input  elm_wakeup_t     [Cfg.NumAddrPipes-1:0]  ld_cancel_i,
    // Address and store-data issue to the LSU (M0)
    output elm_mem_issue_t  [Cfg.NumAddrPipes-1:0]  mem_issue_o,
    output elm_std_issue_t                          std_issue_o,
    // ROB completion and branch resolution
    output elm_complete_t   [Cfg.NumAlu-1:0]        complete_o,
    output elm_br_update_t                          br_update_o,
    // CSR access (ALU0, uop at the ROB head): read request (I1), response (E1, registered in
    // the CSR file), write request (registered in E1)
    output elm_csr_req_t                            csr_rd_req_o,
    input  elm_csr_rsp_t                            csr_rsp_i,
    output elm_csr_req_t                            csr_req_o,
    // Commit flush
    input  elm_flush_t                              flush_i,
    // Error events (register-file ECC), ECC completion (refetch or cause 19) and injection
    output elm_err_event_t                          err_o,
    output elm_complete_t                           ecc_complete_o,
    input  elm_inj_t                                inj_i,
    output logic                                    inj_done_o,
    // Issue packets from elm_issue (I1): integer ports
    input  logic            [Cfg.NumAlu-1:0]        iss_int_valid_i,
    input  elm_uop_t        [Cfg.NumAlu-1:0]        iss_int_uop_i,
    input  logic            [Cfg.NumAlu-1:0][SpecW-1:0] iss_int_spec_i,
    // Issue packets from elm_issue (I1): address pipes
    input  logic            [Cfg.NumAddrPipes-1:0]  iss_mem_valid_i,
    input  elm_uop_t        [Cfg.NumAddrPipes-1:0]  iss_mem_uop_i,
    input  logic            [Cfg.NumAddrPipes-1:0][SpecW-1:0] iss_mem_spec_i,
    // Issue packet from elm_issue (I1): store data
    input  logic                                    iss_std_valid_i,
    input  elm_uop_t                                iss_std_uop_i,
    input  logic            [SpecW-1:0]             iss_std_spec_i,
    // Divider write slot: request (result ready, pdst) and grant from the issue unit
    output elm_wakeup_t                             div_wb_req_o,
    output logic                                    div_busy_o,
    input  logic                                    div_wb_gnt_i,
    // FP side: integer result buses, integer-file read port, FP-to-integer results (request,
    // grant, result two cycles after the grant) and FP store data (M0)
    output elm_wb_t         [Cfg.NumAlu+Cfg.NumAddrPipes-1:0] int_bus_o,
    input  elm_preg_t                               fp_int_raddr_i,
    output logic            [63:0]                  fp_int_rdata_o,
    output elm_rf_check_t                           fp_int_check_o,
    input  elm_wakeup_t                             f2i_req_i,
    output logic                                    f2i_gnt_o,
    input  elm_f2i_res_t                            f2i_res_i,
    input  logic            [63:0]                  fp_std_data_i
);

  localparam int unsigned P = Cfg.NumAlu;
  localparam int unsigned A = Cfg.NumAddrPipes;
  localparam int unsigned NumWb = P + A;
  localparam int unsigned MdPort = P - 1;
  localparam int unsigned NumRd = 2 * P + A + 2;
  localparam int unsigned RdFp = 2 * P + A + 1;  // integer operand of the FP side
  localparam int unsigned RdMem = 2 * P;  // first address-pipe read port
  localparam int unsigned RdStd = 2 * P + A;  // store-data read port

  if (!elm_cfg_fits(Cfg)) begin : gen_chk_cfg
    $fatal(1, "elm_exu: configuration does not fit the shared struct widths");
  end

  // ---------------------------------------------------------------------------------------
  // Kill, load-speculation cancel and bypass helpers
  // ---------------------------------------------------------------------------------------
  elm_br_update_t br_update_q;
  logic           br_kill;
  elm_br_mask_t   br_clear_mask;
  logic [A-1:0]   ldc_q;

  assign br_kill = br_update_q.valid && br_update_q.mispredict;
  assign br_clear_mask = (br_update_q.valid && !br_update_q.mispredict) ?
      (elm_br_mask_t'(1) << br_update_q.ckpt) : '0;

  function automatic logic spec_hit(input logic [SpecW-1:0] m, input logic [A-1:0] ldc);
    return elm_spec_hit(elm_spec_t'(m), elm_ldc_t'(ldc));
  endfunction

  // Load-speculation mask helpers of elm_pkg at this module's mask width
  function automatic logic [SpecW-1:0] spec_age(input logic [SpecW-1:0] m);
    return SpecW'(elm_spec_age(elm_spec_t'(m)));
  endfunction

  elm_wb_t [NumWb-1:0]     bus;
  elm_wb_t [NumWb-1:0]     byp_bus;   // bus with the ports' valid not killed (bypasses)
  elm_wb_t [P-1:0]         port_bus;  // write-back registers of the ports (elm_exu_wb)
  elm_wb_t [P-1:0]         port_byp;  // the same without the kill

  function automatic logic killed(input elm_br_mask_t m, input logic kill, input elm_ckpt_t c,
                                  input logic flush);
    return flush || (kill && m[c]);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ldc_q <= '0;
    end else begin
      for (int unsigned p = 0; p < A; p++) begin
        ldc_q[p] <= ld_cancel_i[p].valid;  // either class: FP store data carries FP masks
      end
    end
  end

  // Result buses: write-back registers of the ports, then the load pipes. The bypasses (E1,
  // M0, and the ECC check of a bypassed operand) take the ports' valid without the kill of
  // the cycle: a killed producer's consumers are killed by the same resolution or flush,
  // and the kill is not on the path into the ALUs, the multiplier and the address adds. The
  // register-file write, the completion and int_bus_o keep it.
  always_comb begin
    bus[P-1:0] = port_bus;
    for (int unsigned p = 0; p < A; p++) begin
      bus[P+p].valid = ld_wb_i[p].valid && !ld_wb_i[p].fp && (ld_wb_i[p].pdst != '0);
      bus[P+p].pdst  = ld_wb_i[p].pdst;
      bus[P+p].fp    = 1'b0;
      bus[P+p].data  = ld_wb_i[p].data;
    end
    byp_bus = bus;
    byp_bus[P-1:0] = port_byp;
  end

  // ---------------------------------------------------------------------------------------
  // Register file (I1 read, write-back write)
  // ---------------------------------------------------------------------------------------
  elm_preg_t [NumRd-1:0]       rf_raddr;
  logic      [NumRd-1:0][63:0] rf_rdata;
  logic      [NumRd-1:0]       rf_checked;
  logic      [NumRd-1:0]       rf_single;
  logic      [NumRd-1:0]       rf_double;
  logic      [NumRd-1:0][7:0]  rf_syndrome;
  logic      [NumRd-1:0]       rf_read_used;
  logic      [NumRd-1:0]       rf_scrub;      // reads that may be scrubbed
  logic      [NumRd-1:0]       rf_scrub_sel;  // port of the word held for the scrub
  logic                        rf_scrub_go;   // its error is reported: write it
  elm_preg_t                   fp_int_raddr_q;  // the FP side's read of the last cycle
  logic      [NumWb-1:0]       rf_we;
  elm_preg_t [NumWb-1:0]       rf_waddr;
  logic      [NumWb-1:0][63:0] rf_wdata;

  always_comb begin
    for (int unsigned k = 0; k < P; k++) begin
      rf_raddr[2*k]       = iss_int_uop_i[k].prs1;
      rf_raddr[2*k+1]     = iss_int_uop_i[k].prs2;
      rf_read_used[2*k]   = iss_int_valid_i[k] && (iss_int_uop_i[k].rs1_type == RtInt);
      rf_read_used[2*k+1] = iss_int_valid_i[k] && (iss_int_uop_i[k].rs2_type == RtInt);
    end
    for (int unsigned p = 0; p < A; p++) begin
      rf_raddr[RdMem+p]     = iss_mem_uop_i[p].prs1;
      rf_read_used[RdMem+p] = iss_mem_valid_i[p] && (iss_mem_uop_i[p].rs1_type == RtInt);
    end
    rf_raddr[RdStd]     = iss_std_uop_i.prs2;
    rf_read_used[RdStd] = iss_std_valid_i && (iss_std_uop_i.rs2_type == RtInt);
    rf_raddr[RdFp]      = fp_int_raddr_i;
    rf_read_used[RdFp]  = 1'b0;  // checked by the FP side's uop only when used
    // Scrub candidates: the reads of uops (their flags count in the consumer stage), and the
    // FP side's read, whose scrub this unit reports itself
    rf_scrub            = rf_read_used;
    rf_scrub[RdFp]      = 1'b1;
    for (int unsigned w = 0; w < NumWb; w++) begin
      rf_we[w]    = bus[w].valid;
      rf_waddr[w] = bus[w].pdst;
      rf_wdata[w] = bus[w].data;
    end
  end

  elm_int_regfile #(
      .Cfg  (Cfg),
      .NumRd(NumRd),
      .NumWr(NumWb)
  ) u_int_rf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .we_i         (rf_we),
      .waddr_i      (rf_waddr),
      .wdata_i      (rf_wdata),
      .raddr_i      (rf_raddr),
      .rdata_o      (rf_rdata),
      .rd_checked_o (rf_checked),
      .rd_single_o  (rf_single),
      .rd_double_o  (rf_double),
      .rd_syndrome_o(rf_syndrome),
      .rd_scrub_i   (rf_scrub),
      .scrub_sel_o  (rf_scrub_sel),
      .scrub_go_i   (rf_scrub_go),
      .inj_i        (inj_i),
      .inj_done_o   (inj_done_o)
  );

  assign fp_int_rdata_o = rf_rdata[RdFp];

  always_ff @(posedge clk_i) begin
    if (rf_checked[RdFp] && rf_single[RdFp]) begin
      fp_int_raddr_q <= fp_int_raddr_i;
    end
  end
  // The FP side counts this read's ECC flag with its own uop (FP execution unit).
  assign fp_int_check_o = '{checked: rf_checked[RdFp], single: rf_single[RdFp],
                            dbl: rf_double[RdFp], syndrome: rf_syndrome[RdFp]};
  assign int_bus_o = bus;

  // ---------------------------------------------------------------------------------------
  // Integer ports: I1 -> E1 registers
  // ---------------------------------------------------------------------------------------
  logic     [P-1:0]            e1_valid_q;
  elm_uop_t [P-1:0]            e1_uop_q;
  logic     [P-1:0][SpecW-1:0] e1_spec_q;
  logic     [P-1:0][63:0]      e1_rs1_q;
  logic     [P-1:0][63:0]      e1_rs2_q;
  // Branch values of port 0 prepared in I1 (they do not depend on registers)
  elm_pc_t                     e1_tgt_q;      // pc + imm
  logic                        e1_tgt_sign_q; // bit PcW of the exact pc + imm (far target)
  logic     [PcW:0]            i1_tgt;        // pc + imm, one bit wider than a pc
  elm_pc_t                     e1_link_q;     // pc + 2 or pc + 4
  logic                        e1_tgt_ok_q;   // pc + imm equals the predicted target

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q <= '0;
    end else begin
      for (int unsigned k = 0; k < P; k++) begin
        e1_valid_q[k] <= iss_int_valid_i[k] &&
            !killed(iss_int_uop_i[k].br_mask, br_kill, br_update_q.ckpt, flush_i.valid) &&
            !spec_hit(iss_int_spec_i[k], ldc_q);
      end
    end
  end

  // The exact direct target: a sign-extended pc plus the offset cannot leave PcW + 1 bits.
  assign i1_tgt = {iss_int_uop_i[0].pc[PcW-1], iss_int_uop_i[0].pc} + (PcW + 1)'($signed(
      iss_int_uop_i[0].imm
  ));

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < P; k++) begin
      if (iss_int_valid_i[k]) begin
        e1_uop_q[k]         <= iss_int_uop_i[k];
        e1_uop_q[k].br_mask <= iss_int_uop_i[k].br_mask & ~br_clear_mask;
        e1_spec_q[k]        <= spec_age(iss_int_spec_i[k]);
        e1_rs1_q[k]         <= rf_rdata[2*k];
        e1_rs2_q[k]         <= rf_rdata[2*k+1];
      end
    end
    if (iss_int_valid_i[0]) begin
      e1_tgt_q      <= i1_tgt[PcW-1:0];
      e1_tgt_sign_q <= i1_tgt[PcW];
      e1_link_q   <= iss_int_uop_i[0].pc + (iss_int_uop_i[0].is_rvc ? PcW'(2) : PcW'(4));
      e1_tgt_ok_q <= (iss_int_uop_i[0].pc + PcW'($signed(iss_int_uop_i[0].imm))) ==
          iss_int_uop_i[0].pred_target;
    end
  end

  // ---------------------------------------------------------------------------------------
  // E1: bypass and execute
  // ---------------------------------------------------------------------------------------
  logic [P-1:0]       e1_live;
  logic [NumRd-1:0]   ecc_flag;  // register-file ECC flag that counts (see ECC recovery)
  logic [P-1:0][63:0] op1;
  logic [P-1:0][63:0] op2;
  elm_wakeup_t [A-1:0] ld_wakeup_d2;  // load wakeups of two cycles before (M0 load selects)
  logic [P-1:0][63:0] alu_a;
  logic [P-1:0][63:0] alu_b;
  logic [P-1:0][63:0] alu_res;

  elm_exu_bypass #(
      .Cfg(Cfg)
  ) u_bypass (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ld_wakeup_i(ld_wakeup_i),
      .i1_valid_i (iss_int_valid_i),
      .i1_uop_i   (iss_int_uop_i),
      .e1_live_i  (e1_live),
      .e1_uop_i   (e1_uop_q),
      .e1_rs1_i   (e1_rs1_q),
      .e1_rs2_i   (e1_rs2_q),
      .bus_i      (byp_bus),
      .op1_o      (op1),
      .op2_o      (op2),
      .ld_wakeup_d2_o(ld_wakeup_d2)
  );

  for (genvar k = 0; k < P; k++) begin : gen_port
    assign e1_live[k] = e1_valid_q[k] && !killed(
        e1_uop_q[k].br_mask, br_kill, br_update_q.ckpt, flush_i.valid
    ) && !spec_hit(
        e1_spec_q[k], ldc_q
    );

    always_comb begin
      unique case (e1_uop_q[k].src1)
        Src1Pc:   alu_a[k] = elm_pc_sext(e1_uop_q[k].pc);
        Src1Zero: alu_a[k] = '0;
        Src1Zimm: alu_a[k] = {59'b0, e1_uop_q[k].rs1};
        default:  alu_a[k] = op1[k];
      endcase
      alu_b[k] = (e1_uop_q[k].src2 == Src2Imm) ? {{32{e1_uop_q[k].imm[31]}}, e1_uop_q[k].imm} :
          op2[k];
    end

    elm_alu u_alu (
        .op_i    (elm_alu_op_e'(e1_uop_q[k].op)),
        .word_i  (e1_uop_q[k].word),
        .a_i     (alu_a[k]),
        .b_i     (alu_b[k]),
        .result_o(alu_res[k])
    );
  end

  // Branch unit (port 0): resolution registered into br_update_q, the kill of the next cycle
  elm_uop_t u0;
  logic     jalr_tgt_bad;
  logic [63:0] jalr_tgt_addr;

  assign u0 = e1_uop_q[0];

  elm_exu_branch #(
      .Cfg(Cfg)
  ) u_branch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .live_i     (e1_live[0]),
      .uop_i      (u0),
      .op1_i      (op1[0]),
      .op2_i      (op2[0]),
      .tgt_i      (e1_tgt_q),
      .tgt_sign_i (e1_tgt_sign_q),
      .link_i     (e1_link_q),
      .tgt_ok_i   (e1_tgt_ok_q),
      .br_update_o(br_update_q),
      .tgt_bad_o  (jalr_tgt_bad),
      .tgt_addr_o (jalr_tgt_addr)
  );

  assign br_update_o = br_update_q;

  // CSR access (port 0): read request in I1, response in E1, write request registered in E1
  elm_exu_csr u_csr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .i1_valid_i  (iss_int_valid_i[0]),
      .i1_uop_i    (iss_int_uop_i[0]),
      .e1_live_i   (e1_live[0]),
      .e1_uop_i    (u0),
      .op1_i       (op1[0]),
      .op2_i       (op2[0]),
      .op1_flag_i  (ecc_flag[0]),
      .csr_rd_req_o(csr_rd_req_o),
      .csr_req_o   (csr_req_o)
  );

  // ---------------------------------------------------------------------------------------
  // Multiplier and divider (port MdPort)
  // ---------------------------------------------------------------------------------------
  elm_uop_t     umd;
  logic         mul_valid;
  logic [63:0]  mul_data;
  elm_preg_t    mul_pdst;
  logic         mul_wen;
  elm_rob_idx_t mul_rob;
  elm_br_mask_t mul_brm;
  logic         div_valid;
  logic [63:0]  div_data;
  elm_preg_t    div_pdst;
  logic         div_wen;
  elm_rob_idx_t div_rob;
  elm_br_mask_t div_brm;
  logic         div_req;
  elm_preg_t    div_req_pdst;

  assign umd = e1_uop_q[MdPort];

  elm_mul u_mul (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (e1_live[MdPort] && (umd.fu == FuMul)),
      .op_i         (elm_mul_op_e'(umd.op)),
      .word_i       (umd.word),
      .a_i          (op1[MdPort]),
      .b_i          (op2[MdPort]),
      .pdst_i       (umd.pdst),
      .wen_i        (umd.rd_type == RtInt),
      .rob_idx_i    (umd.rob_idx),
      .br_mask_i    (umd.br_mask),
      .br_update_i  (br_update_q),
      .flush_i      (flush_i.valid),
      .res_valid_o  (mul_valid),
      .res_data_o   (mul_data),
      .res_pdst_o   (mul_pdst),
      .res_wen_o    (mul_wen),
      .res_rob_idx_o(mul_rob),
      .res_br_mask_o(mul_brm)
  );

  elm_div u_div (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (e1_live[MdPort] && (umd.fu == FuDiv)),
      .op_i         (elm_div_op_e'(umd.op)),
      .word_i       (umd.word),
      .a_i          (op1[MdPort]),
      .b_i          (op2[MdPort]),
      .pdst_i       (umd.pdst),
      .wen_i        (umd.rd_type == RtInt),
      .rob_idx_i    (umd.rob_idx),
      .br_mask_i    (umd.br_mask),
      .busy_o       (div_busy_o),
      .br_update_i  (br_update_q),
      .flush_i      (flush_i.valid),
      .req_o        (div_req),
      .req_pdst_o   (div_req_pdst),
      .gnt_i        (div_wb_gnt_i && div_req),
      .res_valid_o  (div_valid),
      .res_data_o   (div_data),
      .res_pdst_o   (div_pdst),
      .res_wen_o    (div_wen),
      .res_rob_idx_o(div_rob),
      .res_br_mask_o(div_brm)
  );

  // ---------------------------------------------------------------------------------------
  // Write-back registers and the write slot of the last port (elm_exu_wb)
  // ---------------------------------------------------------------------------------------
  elm_exu_wb #(
      .Cfg(Cfg)
  ) u_wb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .e1_live_i      (e1_live),
      .e1_uop_i       (e1_uop_q),
      .alu_res_i      (alu_res),
      .link_i         (e1_link_q),
      .csr_rsp_i      (csr_rsp_i),
      .tgt_bad_i      (jalr_tgt_bad),
      .tgt_addr_i     (jalr_tgt_addr),
      .mul_valid_i    (mul_valid),
      .mul_data_i     (mul_data),
      .mul_pdst_i     (mul_pdst),
      .mul_wen_i      (mul_wen),
      .mul_rob_i      (mul_rob),
      .mul_brm_i      (mul_brm),
      .div_valid_i    (div_valid),
      .div_data_i     (div_data),
      .div_pdst_i     (div_pdst),
      .div_wen_i      (div_wen),
      .div_rob_i      (div_rob),
      .div_brm_i      (div_brm),
      .div_req_i      (div_req),
      .div_req_pdst_i (div_req_pdst),
      .f2i_req_i      (f2i_req_i),
      .f2i_gnt_o      (f2i_gnt_o),
      .f2i_res_i      (f2i_res_i),
      .div_wb_req_o   (div_wb_req_o),
      .div_wb_gnt_i   (div_wb_gnt_i),
      .br_kill_i      (br_kill),
      .br_ckpt_i      (br_update_q.ckpt),
      .br_clear_mask_i(br_clear_mask),
      .flush_i        (flush_i.valid),
      .bus_o          (port_bus),
      .byp_o          (port_byp),
      .complete_o     (complete_o)
  );

  // ---------------------------------------------------------------------------------------
  // Address pipes and store data: I1 read, M0 output with bypass (elm_exu_mem)
  // ---------------------------------------------------------------------------------------
  elm_uop_t [A-1:0]       m0_uop;
  logic     [A-1:0]       m0_live;  // M0 uop not killed (mem_issue_o's valid is not)
  elm_uop_t               sd_uop;
  logic     [A-1:0][63:0] mem_base;

  for (genvar p = 0; p < A; p++) begin : gen_mem_base
    assign mem_base[p] = rf_rdata[RdMem+p];
  end

  elm_exu_mem #(
      .Cfg(Cfg)
  ) u_mem (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .iss_mem_valid_i(iss_mem_valid_i),
      .iss_mem_uop_i  (iss_mem_uop_i),
      .iss_mem_spec_i (iss_mem_spec_i),
      .base_i         (mem_base),
      .iss_std_valid_i(iss_std_valid_i),
      .iss_std_uop_i  (iss_std_uop_i),
      .iss_std_spec_i (iss_std_spec_i),
      .std_i          (rf_rdata[RdStd]),
      .ld_wakeup_d2_i (ld_wakeup_d2),
      .bus_i          (byp_bus),
      .fp_std_data_i  (fp_std_data_i),
      .br_kill_i      (br_kill),
      .br_ckpt_i      (br_update_q.ckpt),
      .br_clear_mask_i(br_clear_mask),
      .flush_i        (flush_i.valid),
      .ldc_i          (ldc_q),
      .mem_issue_o    (mem_issue_o),
      .std_issue_o    (std_issue_o),
      .m0_uop_o       (m0_uop),
      .m0_live_o      (m0_live),
      .sd_uop_o       (sd_uop)
  );

  // ---------------------------------------------------------------------------------------
  // Register-file ECC recovery (elm_exu_ecc): the flags of the I1 read travel with the uop;
  // in E1, M0 or the store-data stage a flag counts when that operand was not bypassed and
  // the uop is live; the oldest flagged uop completes with refetch or cause 19.
  // ---------------------------------------------------------------------------------------
  elm_preg_t    [NumRd-1:0] ecc_preg;
  logic         [NumRd-1:0] ecc_live;
  elm_rob_idx_t [NumRd-1:0] ecc_rob;
  elm_br_mask_t [NumRd-1:0] ecc_brm;

  always_comb begin
    for (int unsigned k = 0; k < P; k++) begin
      ecc_preg[2*k]   = e1_uop_q[k].prs1;
      ecc_preg[2*k+1] = e1_uop_q[k].prs2;
      ecc_live[2*k]   = e1_live[k];
      ecc_live[2*k+1] = e1_live[k];
      ecc_rob[2*k]    = e1_uop_q[k].rob_idx;
      ecc_rob[2*k+1]  = e1_uop_q[k].rob_idx;
      ecc_brm[2*k]    = e1_uop_q[k].br_mask & ~br_clear_mask;
      ecc_brm[2*k+1]  = e1_uop_q[k].br_mask & ~br_clear_mask;
    end
    for (int unsigned p = 0; p < A; p++) begin
      ecc_preg[RdMem+p] = m0_uop[p].prs1;
      ecc_live[RdMem+p] = m0_live[p];
      ecc_rob[RdMem+p]  = m0_uop[p].rob_idx;
      ecc_brm[RdMem+p]  = mem_issue_o[p].uop.br_mask;
    end
    ecc_preg[RdStd] = sd_uop.prs2;
    ecc_live[RdStd] = std_issue_o.valid && (sd_uop.rs2_type != RtFp);
    // The FP side's integer operand (RdFp) is consumed in the FP execution stages: its flag
    // is counted there, with the FP uop (fp_int_check_o: refetch, or cause 19 and the report
    // of a double-bit error). Its single-bit error is reported here, with the scrub.
    ecc_preg[RdFp]  = fp_int_raddr_q;
    ecc_live[RdFp]  = 1'b0;
    ecc_rob[RdStd]  = sd_uop.rob_idx;
    ecc_brm[RdStd]  = std_issue_o.br_mask;
    ecc_rob[RdFp]   = '0;
    ecc_brm[RdFp]   = '0;
  end

  elm_exu_ecc #(
      .Cfg(Cfg)
  ) u_ecc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rd_used_i    (rf_read_used),
      .rd_checked_i (rf_checked),
      .rd_single_i  (rf_single),
      .rd_double_i  (rf_double),
      .rd_syndrome_i(rf_syndrome),
      .use_preg_i   (ecc_preg),
      .use_live_i   (ecc_live),
      .use_rob_i    (ecc_rob),
      .use_br_mask_i(ecc_brm),
      .bus_i        (byp_bus),
      .scrub_sel_i  (rf_scrub_sel),
      .scrub_rep_i  (NumRd'(1) << RdFp),
      .scrub_go_o   (rf_scrub_go),
      .br_kill_i    (br_kill),
      .br_ckpt_i    (br_update_q.ckpt),
      .flush_i      (flush_i.valid),
      .flag_o       (ecc_flag),
      .err_o        (err_o),
      .complete_o   (ecc_complete_o)
  );

  // Fields of the inputs and uops that this unit does not use.
  logic unused_inputs;
  always_comb begin
    // Of the ECC flags only port 0's (the CSR write operand) is used here.
    unused_inputs = flush_i.pc[0] ^ (^u0) ^ (^umd) ^ (^sd_uop) ^ (^ecc_flag[NumRd-1:1]);
    for (int unsigned p = 0; p < A; p++) begin
      unused_inputs ^= ld_cancel_i[p].pdst[0];
    end
  end

`ifndef SYNTHESIS
  a_div_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (e1_live[MdPort] && (umd.fu == FuDiv)) |-> !div_busy_o)
  else $error("elm_exu: divide started while the divider is busy");
  for (genvar k = 1; k < P; k++) begin : gen_sva_p0_only
    a_p0_only :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        e1_valid_q[k] |-> (e1_uop_q[k].fu != FuBr) && (e1_uop_q[k].fu != FuCsr))
    else $error("elm_exu: branch or CSR uop on a port other than 0");
  end
`endif

endmodule
