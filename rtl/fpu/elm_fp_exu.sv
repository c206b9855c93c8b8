// elm_fp_exu: FP register read, bypass and write-back around elm_fpu.
// I1: the FP issue packets read elm_fp_regfile (port P0 three sources, port P1 two) and, for
// an integer rs1 of P1 (FCVT.*.X, FMV.*.X), the integer file through int_raddr_o; the store-
// data packet reads its FP rs2. EX (request cycle): FP operands are bypassed from every FP
// result bus (FMA, misc and loads by a select registered in I1 from the FPU's next-cycle tags
// and the load wakeups of two cycles before, divide by tag compare), DYN rounding takes frm,
// the requests go to elm_fpu; the FP store data leaves in M0. A uop whose load speculation
// (iss_spec_i) the registered load cancel hits is dropped in I1 or EX, before its request.
// Write-back: FP results and FP load data write the FP file, bypass to EX and complete in the
// ROB with their flags. Results with an integer destination enter an eight-entry buffer
// (elm_fp_exu_f2i) whose oldest entry requests the integer write slot of the multiplier/
// divider port (f2i_req_o/f2i_gnt_i, a grant possible in every cycle); the result follows two
// cycles after the grant (f2i_res_o). f2i_allow_o admits such a uop only when every one in
// flight has a buffer entry.
// Register-file ECC (elm_fp_exu_ecc): the I1 flags travel with the uop and count in EX (M0
// for store data) for a live, unbypassed operand; the oldest flagged uop is refetched (single)
// or takes cause 19 (double); the FP file scrubs only the word of the reported read.
// Kill: by branch mask in every stage, all on flush, from the registered kill of the previous
// cycle (f2i_res_o this cycle's too). Latency: I1 1, then FMA 4, misc 3. Handshake: f2i_req/gnt.
module elm_fp_exu
  import elm_pkg::*;
#(
    parameter elm_cfg_t     Cfg     = ElmCfgApplication,
    localparam int unsigned NumFpWb = elm_fp_wb_ports(Cfg),
    localparam int unsigned A       = Cfg.NumAddrPipes,
    localparam int unsigned SpecW   = LdShadow * Cfg.NumAddrPipes
) (
    // Clock and reset
    input  logic                               clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Issue packets (I1) from elm_fp_issue: port 0 FMA, port 1 misc and divide
    input  logic           [1:0]               iss_valid_i,
    input  elm_uop_t       [1:0]               iss_uop_i,
    input  logic           [1:0][SpecW-1:0]    iss_spec_i,
    // Integer file read for the integer operand of port 1 (I1) and its ECC check
    output elm_preg_t                          int_raddr_o,
    input  logic           [63:0]              int_rdata_i,
    input  elm_rf_check_t                      int_check_i,
    // Dynamic rounding mode
    input  logic           [2:0]               frm_i,
    // FPU ports
    output elm_fpu_req_t                       fma_req_o,
    input  elm_fpu_rsp_t                       fma_rsp_i,
    input  elm_wakeup_t                        fma_tag_i,
    output elm_fpu_req_t                       misc_req_o,
    input  elm_fpu_rsp_t                       misc_rsp_i,
    input  elm_wakeup_t                        misc_tag_i,
    input  elm_fpu_rsp_t                       div_rsp_i,
    // FP load data from the load pipes, load wakeups (M0) and cancels (M2)
    input  elm_wb_t        [A-1:0]             ld_wb_i,
    input  elm_wakeup_t    [A-1:0]             ld_wakeup_i,
    input  elm_wakeup_t    [A-1:0]             ld_cancel_i,
    // Store data: packet of the memory queue (I1) and its FP data (M0)
    input  logic                               iss_std_valid_i,
    input  elm_uop_t                           iss_std_uop_i,
    output logic           [63:0]              fp_std_data_o,
    // The store-data packet leaves in M0 (live: not killed, not cancelled by load speculation)
    input  logic                               std_live_i,
    // ROB completion (FMA, misc with an FP destination, divide/square root)
    output elm_complete_t  [FpCompletePorts-1:0] complete_o,
    // FP-to-integer results: write-slot request and grant, result two cycles after the grant
    output logic                               f2i_allow_o,
    output elm_wakeup_t                        f2i_req_o,
    input  logic                               f2i_gnt_i,
    output elm_f2i_res_t                       f2i_res_o,
    // Branch resolution and commit flush
    input  elm_br_update_t                     br_update_i,
    input  elm_flush_t                         flush_i,
    // Register-file ECC: error events, completion (refetch or cause 19), fault injection
    output elm_err_event_t                     err_o,
    output elm_complete_t                      ecc_complete_o,
    input  elm_inj_t                           inj_i,
    output logic                               inj_done_o
);

  localparam int unsigned PortFma = 0;
  localparam int unsigned PortMisc = 1;
  localparam int unsigned BusFma = 0;
  localparam int unsigned BusMisc = 1;
  localparam int unsigned BusDiv = 2;
  localparam int unsigned BusLd = 3;
  localparam int unsigned NumRd = 6;
  localparam int unsigned RdStd = 5;
  localparam int unsigned NumChk = NumRd + 1;  // FP reads and the integer operand
  localparam int unsigned ChkInt = NumRd;  // the integer operand of port 1
  localparam int unsigned NumEarly = 2 + A;  // early bypass selects: FMA, misc, load pipes

  if (!elm_cfg_fits(Cfg)) begin : gen_chk_cfg
    $fatal(1, "elm_fp_exu: configuration does not fit the shared struct widths");
  end
  if (NumFpWb != BusLd + A) begin : gen_chk_wb
    $fatal(1, "elm_fp_exu: FP result bus count does not match the ports");
  end

  // ---------------------------------------------------------------------------------------
  // Kill helpers
  // ---------------------------------------------------------------------------------------
  logic         br_kill;
  elm_br_mask_t clear_bit;

  assign br_kill = br_update_i.valid && br_update_i.mispredict;
  assign clear_bit = (br_update_i.valid && !br_update_i.mispredict) ?
      (elm_br_mask_t'(1) << br_update_i.ckpt) : '0;

  // The kill of in-flight FP work: the mispredicted checkpoint (one-hot) and the flush of the
  // previous cycle, registered, as inside elm_fpu. A result of the resolution's own cycle is
  // not withdrawn: the ROB drops completions of killed entries and every consumer of it
  // carries the same mask bit, so it dies in the next cycle.
  elm_br_mask_t kill_mask_q;
  logic         kill_all_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_mask_q <= '0;
      kill_all_q  <= 1'b0;
    end else begin
      kill_mask_q <= br_kill ? (elm_br_mask_t'(1) << br_update_i.ckpt) : '0;
      kill_all_q  <= flush_i.valid;
    end
  end

  function automatic logic dead(input elm_br_mask_t m, input elm_br_mask_t km, input logic ka);
    return ka || ((m & km) != '0);
  endfunction

  // Load-speculation mask helpers of elm_pkg at this module's mask width
  function automatic logic [SpecW-1:0] spec_age(input logic [SpecW-1:0] m);
    return SpecW'(elm_spec_age(elm_spec_t'(m)));
  endfunction

  function automatic logic spec_hit(input logic [SpecW-1:0] m, input logic [A-1:0] ldc);
    return elm_spec_hit(elm_spec_t'(m), elm_ldc_t'(ldc));
  endfunction

  // Registered load cancels (either class: the mask bit names the pipe's load) and the load
  // wakeups of the two cycles before (early load bypass select of I1).
  logic        [A-1:0]      ldc_q;
  elm_wakeup_t [1:0][A-1:0] lwk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ldc_q <= '0;
      lwk_q <= '0;
    end else begin
      for (int unsigned p = 0; p < A; p++) begin
        ldc_q[p] <= ld_cancel_i[p].valid;
      end
      lwk_q[0] <= ld_wakeup_i;
      lwk_q[1] <= lwk_q[0];
    end
  end

  function automatic logic is_f2i(input elm_fu_e fu, input elm_rtype_e rd_type);
    return (fu == FuFmisc) && (rd_type != RtFp);
  endfunction

  // ---------------------------------------------------------------------------------------
  // FP result buses
  // ---------------------------------------------------------------------------------------
  elm_wb_t [NumFpWb-1:0] bus;

  always_comb begin
    // The FPU has applied the registered kill to its responses.
    bus[BusFma] = '{valid: fma_rsp_i.valid && fma_rsp_i.pdst_fp, pdst: fma_rsp_i.pdst,
        fp: 1'b1, data: fma_rsp_i.data};
    bus[BusMisc] = '{valid: misc_rsp_i.valid && misc_rsp_i.pdst_fp, pdst: misc_rsp_i.pdst,
        fp: 1'b1, data: misc_rsp_i.data};
    bus[BusDiv] = '{valid: div_rsp_i.valid && div_rsp_i.pdst_fp, pdst: div_rsp_i.pdst,
        fp: 1'b1, data: div_rsp_i.data};
    for (int unsigned p = 0; p < A; p++) begin
      bus[BusLd+p] = ld_wb_i[p];
      bus[BusLd+p].valid = ld_wb_i[p].valid && ld_wb_i[p].fp;
    end
  end

  function automatic logic [63:0] bypass(input elm_preg_t preg, input logic [63:0] rf_val,
                                         input elm_wb_t [NumFpWb-1:0] b);
    bypass = rf_val;
    for (int unsigned w = 0; w < NumFpWb; w++) begin
      if (b[w].valid && (b[w].pdst == preg)) begin
        bypass = b[w].data;
      end
    end
  endfunction

  // Operand bypass of EX. The FMA, misc and load results are selected by a one-hot select
  // registered in I1 (early: FMA, misc, then one bit per load pipe), so that only an AND-OR
  // stands between the FPU's response registers or the load pipes' write-back registers and
  // the next request; the divide/square-root bus is compared by tag here. An early select
  // whose result is killed or whose load is cancelled picks a dead value only for a consumer
  // killed or cancelled with it.
  function automatic logic [63:0] bypass_ex(input logic [NumEarly-1:0] early, input elm_preg_t preg,
                                            input logic [63:0] rf_val,
                                            input elm_wb_t [NumFpWb-1:0] b);
    logic [63:0] late;
    logic [63:0] sel;
    late = rf_val;
    if (b[BusDiv].valid && (b[BusDiv].pdst == preg)) begin
      late = b[BusDiv].data;
    end
    sel = ({64{early[0]}} & b[BusFma].data) | ({64{early[1]}} & b[BusMisc].data);
    for (int unsigned p = 0; p < A; p++) begin
      sel |= {64{early[2+p]}} & b[BusLd+p].data;
    end
    return sel | ({64{early == '0}} & late);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------------------
  elm_preg_t [NumRd-1:0]         rf_raddr;
  logic      [NumRd-1:0][63:0]   rf_rdata;
  logic      [NumRd-1:0]         rf_checked;
  logic      [NumRd-1:0]         rf_single;
  logic      [NumRd-1:0]         rf_double;
  logic      [NumRd-1:0][7:0]    rf_syndrome;
  logic      [NumRd-1:0]         rf_read_used;
  logic      [NumRd-1:0]         rf_scrub_sel;  // port of the word held for the scrub
  logic                          rf_scrub_go;   // its error is reported now: write it
  logic      [NumFpWb-1:0]       rf_we;
  elm_preg_t [NumFpWb-1:0]       rf_waddr;
  logic      [NumFpWb-1:0][63:0] rf_wdata;

  always_comb begin
    rf_raddr[0] = iss_uop_i[PortFma].prs1;
    rf_raddr[1] = iss_uop_i[PortFma].prs2;
    rf_raddr[2] = iss_uop_i[PortFma].prs3;
    rf_raddr[3] = iss_uop_i[PortMisc].prs1;
    rf_raddr[4] = iss_uop_i[PortMisc].prs2;
    rf_raddr[RdStd] = iss_std_uop_i.prs2;
    rf_read_used[0] = iss_valid_i[PortFma] && (iss_uop_i[PortFma].rs1_type == RtFp);
    rf_read_used[1] = iss_valid_i[PortFma] && (iss_uop_i[PortFma].rs2_type == RtFp);
    rf_read_used[2] = iss_valid_i[PortFma] && (iss_uop_i[PortFma].rs3_type == RtFp);
    rf_read_used[3] = iss_valid_i[PortMisc] && (iss_uop_i[PortMisc].rs1_type == RtFp);
    rf_read_used[4] = iss_valid_i[PortMisc] && (iss_uop_i[PortMisc].rs2_type == RtFp);
    rf_read_used[RdStd] = iss_std_valid_i && (iss_std_uop_i.rs2_type == RtFp);
    for (int unsigned w = 0; w < NumFpWb; w++) begin
      rf_we[w]    = bus[w].valid;
      rf_waddr[w] = bus[w].pdst;
      rf_wdata[w] = bus[w].data;
    end
  end

  elm_fp_regfile #(
      .Cfg  (Cfg),
      .NumRd(NumRd),
      .NumWr(NumFpWb)
  ) u_fp_rf (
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
      .rd_scrub_i   (rf_read_used),
      .scrub_sel_o  (rf_scrub_sel),
      .scrub_go_i   (rf_scrub_go),
      .inj_i        (inj_i),
      .inj_done_o   (inj_done_o)
  );

  assign int_raddr_o = iss_uop_i[PortMisc].prs1;

  // ---------------------------------------------------------------------------------------
  // I1 -> EX registers
  // ---------------------------------------------------------------------------------------
  logic     [1:0]       ex_valid_q;
  elm_uop_t [1:0]       ex_uop_q;
  logic     [1:0][SpecW-1:0] ex_spec_q;
  logic     [1:0][63:0] ex_a_q;
  logic     [1:0][63:0] ex_b_q;
  logic     [63:0]      ex_c_q;
  logic     [4:0][NumEarly-1:0] ex_sel_q;  // early select of the five FP reads: {ld, misc, FMA}
  logic     [4:0][NumEarly-1:0] i1_sel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_valid_q <= '0;
    end else begin
      for (int unsigned k = 0; k < 2; k++) begin
        ex_valid_q[k] <= iss_valid_i[k] && !dead(iss_uop_i[k].br_mask, kill_mask_q, kill_all_q) &&
            !spec_hit(iss_spec_i[k], ldc_q);
      end
    end
  end

  // I1: which read finds its register on the FMA, misc or a load bus of the next cycle (a load
  // that woke its consumers two cycles before writes back in the next cycle)
  always_comb begin
    for (int unsigned r = 0; r < 5; r++) begin
      i1_sel[r][0] = fma_tag_i.valid && (fma_tag_i.pdst == rf_raddr[r]);
      i1_sel[r][1] = misc_tag_i.valid && (misc_tag_i.pdst == rf_raddr[r]);
      for (int unsigned p = 0; p < A; p++) begin
        i1_sel[r][2+p] = lwk_q[1][p].valid && lwk_q[1][p].fp && (lwk_q[1][p].pdst == rf_raddr[r]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < 2; k++) begin
      if (iss_valid_i[k]) begin
        ex_uop_q[k]         <= iss_uop_i[k];
        ex_uop_q[k].br_mask <= iss_uop_i[k].br_mask & ~clear_bit;
        ex_spec_q[k]        <= spec_age(iss_spec_i[k]);
      end
    end
    if (iss_valid_i[PortFma]) begin
      ex_sel_q[2:0]   <= i1_sel[2:0];
      ex_a_q[PortFma] <= rf_rdata[0];
      ex_b_q[PortFma] <= rf_rdata[1];
      ex_c_q          <= rf_rdata[2];
    end
    if (iss_valid_i[PortMisc]) begin
      ex_sel_q[4:3] <= i1_sel[4:3];
      unique case (iss_uop_i[PortMisc].rs1_type)
        RtInt:   ex_a_q[PortMisc] <= int_rdata_i;
        RtFp:    ex_a_q[PortMisc] <= rf_rdata[3];
        default: ex_a_q[PortMisc] <= '0;
      endcase
      ex_b_q[PortMisc] <= rf_rdata[4];
    end
  end

  // ---------------------------------------------------------------------------------------
  // EX: bypass and FPU requests
  // ---------------------------------------------------------------------------------------

  logic [1:0]  ex_live;
  logic [63:0] fma_a;
  logic [63:0] fma_b;
  logic [63:0] fma_c;
  logic [63:0] misc_a;
  logic [63:0] misc_b;

  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      ex_live[k] = ex_valid_q[k] && !dead(ex_uop_q[k].br_mask, kill_mask_q, kill_all_q) &&
          !spec_hit(ex_spec_q[k], ldc_q);
    end
    fma_a = bypass_ex(ex_sel_q[0], ex_uop_q[PortFma].prs1, ex_a_q[PortFma], bus);
    fma_b = bypass_ex(ex_sel_q[1], ex_uop_q[PortFma].prs2, ex_b_q[PortFma], bus);
    fma_c = bypass_ex(ex_sel_q[2], ex_uop_q[PortFma].prs3, ex_c_q, bus);
    misc_a = (ex_uop_q[PortMisc].rs1_type == RtFp) ?
        bypass_ex(ex_sel_q[3], ex_uop_q[PortMisc].prs1, ex_a_q[PortMisc], bus) :
        ex_a_q[PortMisc];
    misc_b = bypass_ex(ex_sel_q[4], ex_uop_q[PortMisc].prs2, ex_b_q[PortMisc], bus);
  end

  // Requests; DYN rounding (111) takes frm
  for (genvar k = 0; k < 2; k++) begin : gen_req
    elm_fpu_req_t r;
    always_comb begin
      r.valid     = ex_live[k];
      r.op        = elm_fp_op_e'(ex_uop_q[k].op);
      r.fp_double = ex_uop_q[k].fp_double;
      r.word      = ex_uop_q[k].word;
      r.rm        = (ex_uop_q[k].rm == 3'b111) ? frm_i : ex_uop_q[k].rm;
      r.a         = (k == PortFma) ? fma_a : misc_a;
      r.b         = (k == PortFma) ? fma_b : misc_b;
      r.c         = (k == PortFma) ? fma_c : '0;
      r.pdst      = ex_uop_q[k].pdst;
      r.pdst_fp   = (ex_uop_q[k].rd_type == RtFp);
      r.rob_idx   = ex_uop_q[k].rob_idx;
      r.br_mask   = ex_uop_q[k].br_mask & ~clear_bit;
    end
  end

  assign fma_req_o  = gen_req[PortFma].r;
  assign misc_req_o = gen_req[PortMisc].r;

  // ---------------------------------------------------------------------------------------
  // Store data (I1 read, M0 bypass)
  // ---------------------------------------------------------------------------------------
  elm_preg_t    sd_preg_q;
  logic [63:0]  sd_data_q;
  logic         sd_fp_q;
  elm_rob_idx_t sd_rob_q;
  elm_br_mask_t sd_brm_q;

  always_ff @(posedge clk_i) begin
    if (iss_std_valid_i) begin
      sd_preg_q <= iss_std_uop_i.prs2;
      sd_data_q <= rf_rdata[RdStd];
      sd_fp_q   <= (iss_std_uop_i.rs2_type == RtFp);
      sd_rob_q  <= iss_std_uop_i.rob_idx;
      sd_brm_q  <= iss_std_uop_i.br_mask & ~clear_bit;
    end
  end

  assign fp_std_data_o = bypass(sd_preg_q, sd_data_q, bus);

  // ---------------------------------------------------------------------------------------
  // Register-file ECC recovery (elm_fp_exu_ecc)
  // ---------------------------------------------------------------------------------------
  elm_preg_t    [NumChk-1:0] ecc_preg;
  logic         [NumChk-1:0] ecc_live;
  elm_rob_idx_t [NumChk-1:0] ecc_rob;
  elm_br_mask_t [NumChk-1:0] ecc_brm;
  logic                      int_used;  // the integer operand of port 1 in I1

  assign int_used = iss_valid_i[PortMisc] && (iss_uop_i[PortMisc].rs1_type == RtInt);

  // EX (M0 for the store data): the consumer of each read
  always_comb begin
    ecc_preg[0]      = ex_uop_q[PortFma].prs1;
    ecc_preg[1]      = ex_uop_q[PortFma].prs2;
    ecc_preg[2]      = ex_uop_q[PortFma].prs3;
    ecc_preg[3]      = ex_uop_q[PortMisc].prs1;
    ecc_preg[4]      = ex_uop_q[PortMisc].prs2;
    ecc_preg[RdStd]  = sd_preg_q;
    ecc_preg[ChkInt] = ex_uop_q[PortMisc].prs1;
    for (int unsigned r = 0; r < 3; r++) begin
      ecc_live[r] = ex_live[PortFma];
      ecc_rob[r]  = ex_uop_q[PortFma].rob_idx;
      ecc_brm[r]  = ex_uop_q[PortFma].br_mask & ~clear_bit;
    end
    for (int unsigned r = 3; r < 5; r++) begin
      ecc_live[r] = ex_live[PortMisc];
      ecc_rob[r]  = ex_uop_q[PortMisc].rob_idx;
      ecc_brm[r]  = ex_uop_q[PortMisc].br_mask & ~clear_bit;
    end
    ecc_live[ChkInt] = ex_live[PortMisc];
    ecc_rob[ChkInt]  = ex_uop_q[PortMisc].rob_idx;
    ecc_brm[ChkInt]  = ex_uop_q[PortMisc].br_mask & ~clear_bit;
    ecc_live[RdStd]  = std_live_i && sd_fp_q && !dead(sd_brm_q, kill_mask_q, kill_all_q);
    ecc_rob[RdStd]   = sd_rob_q;
    ecc_brm[RdStd]   = sd_brm_q & ~clear_bit;
  end

  elm_fp_exu_ecc #(
      .Cfg    (Cfg),
      .NumRd  (NumRd),
      .NumFpWb(NumFpWb)
  ) u_ecc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rd_used_i     (rf_read_used),
      .rd_checked_i  (rf_checked),
      .rd_single_i   (rf_single),
      .rd_double_i   (rf_double),
      .rd_syndrome_i (rf_syndrome),
      .int_used_i    (int_used),
      .int_check_i   (int_check_i),
      .use_preg_i    (ecc_preg),
      .use_live_i    (ecc_live),
      .use_rob_i     (ecc_rob),
      .use_br_mask_i (ecc_brm),
      .bus_i         (bus),
      .scrub_sel_i   (rf_scrub_sel),
      .scrub_go_o    (rf_scrub_go),
      .kill_mask_i   (kill_mask_q),
      .kill_all_i    (kill_all_q),
      .clear_bit_i   (clear_bit),
      .err_o         (err_o),
      .complete_o    (ecc_complete_o)
  );

`ifndef SYNTHESIS
  // The race of the test plan on the FP side: a mispredict in the cycle of an ECC completion.
  c_ecc_mispredict :
  cover property (@(posedge clk_i) disable iff (!rst_ni) u_ecc.ecc_cpl_v_q && br_kill);
`endif

  // ---------------------------------------------------------------------------------------
  // Completion of uops with an FP destination
  // ---------------------------------------------------------------------------------------
  function automatic elm_complete_t rsp_complete(input logic valid, input elm_rob_idx_t rob_idx,
                                                 input logic [4:0] fflags);
    elm_complete_t c;
    c = '0;
    c.valid   = valid;
    c.rob_idx = rob_idx;
    c.fflags  = fflags;
    return c;
  endfunction

  assign complete_o[0] = rsp_complete(bus[BusFma].valid, fma_rsp_i.rob_idx, fma_rsp_i.fflags);
  assign complete_o[1] = rsp_complete(bus[BusMisc].valid, misc_rsp_i.rob_idx,
                                      misc_rsp_i.fflags);
  assign complete_o[2] = rsp_complete(bus[BusDiv].valid, div_rsp_i.rob_idx, div_rsp_i.fflags);

  // ---------------------------------------------------------------------------------------
  // FP-to-integer results: in-flight count, buffer, write-slot request (elm_fp_exu_f2i)
  // ---------------------------------------------------------------------------------------
  logic i1_f2i;
  logic ex_f2i_valid;
  logic ex_f2i_live;

  assign i1_f2i = iss_valid_i[PortMisc] &&
      is_f2i(iss_uop_i[PortMisc].fu, iss_uop_i[PortMisc].rd_type);
  assign ex_f2i_valid = ex_valid_q[PortMisc] &&
      is_f2i(ex_uop_q[PortMisc].fu, ex_uop_q[PortMisc].rd_type);
  assign ex_f2i_live = ex_live[PortMisc] &&
      is_f2i(ex_uop_q[PortMisc].fu, ex_uop_q[PortMisc].rd_type);

  elm_fp_exu_f2i #(
      .Cfg(Cfg)
  ) u_f2i (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .i1_f2i_i      (i1_f2i),
      .ex_f2i_valid_i(ex_f2i_valid),
      .ex_f2i_live_i (ex_f2i_live),
      .ex_br_mask_i  (ex_uop_q[PortMisc].br_mask),
      .misc_rsp_i    (misc_rsp_i),
      .f2i_allow_o   (f2i_allow_o),
      .f2i_req_o     (f2i_req_o),
      .f2i_gnt_i     (f2i_gnt_i),
      .f2i_res_o     (f2i_res_o),
      .kill_mask_i   (kill_mask_q),
      .kill_all_i    (kill_all_q),
      .clear_bit_i   (clear_bit),
      .br_kill_i     (br_kill),
      .br_ckpt_i     (br_update_i.ckpt),
      .flush_i       (flush_i.valid)
  );

  // Fields not used here
  logic unused_inputs;
  // (the FMA and divide masks: their kill is applied inside elm_fpu)
  assign unused_inputs = ^{flush_i.pc, iss_std_uop_i, br_update_i, fma_rsp_i.br_mask,
                           div_rsp_i.br_mask, fma_tag_i.fp, misc_tag_i.fp, ld_cancel_i};

`ifndef SYNTHESIS
  // The early select of I1 picks exactly the FMA, misc or load bus that carries a used FP
  // source of a live uop in EX. A uop killed by this cycle's resolution or flush is left out:
  // the load pipes drop a killed load's write-back in that cycle already, the uop one later.
  logic [1:0] sva_kill_now;
  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      sva_kill_now[k] = flush_i.valid || (br_kill && ex_uop_q[k].br_mask[br_update_i.ckpt]);
    end
  end
  for (genvar r = 0; r < 5; r++) begin : gen_sva_sel
    localparam int unsigned K = (r < 3) ? PortFma : PortMisc;
    elm_preg_t  preg;
    elm_rtype_e rtype;
    always_comb begin
      unique case (r)
        0, 3:    preg = ex_uop_q[K].prs1;
        1, 4:    preg = ex_uop_q[K].prs2;
        default: preg = ex_uop_q[K].prs3;
      endcase
      unique case (r)
        0, 3:    rtype = ex_uop_q[K].rs1_type;
        1, 4:    rtype = ex_uop_q[K].rs2_type;
        default: rtype = ex_uop_q[K].rs3_type;
      endcase
    end
    logic [NumEarly-1:0] expect_sel;
    always_comb begin
      expect_sel[0] = bus[BusFma].valid && (bus[BusFma].pdst == preg);
      expect_sel[1] = bus[BusMisc].valid && (bus[BusMisc].pdst == preg);
      for (int unsigned p = 0; p < A; p++) begin
        expect_sel[2+p] = bus[BusLd+p].valid && (bus[BusLd+p].pdst == preg);
      end
    end
    a_early_sel :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (ex_live[K] && (rtype == RtFp) && !sva_kill_now[K]) |-> (ex_sel_q[r] == expect_sel))
    else $error("elm_fp_exu: early bypass select of read %0d wrong", r);
  end
  a_fma_fp_dst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fma_rsp_i.valid |-> fma_rsp_i.pdst_fp)
  else $error("elm_fp_exu: FMA result for the integer file");
`endif

endmodule
