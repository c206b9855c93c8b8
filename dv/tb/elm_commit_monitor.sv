// elm_commit_monitor: writes a commit log in Spike's --log-commits text format, bound into
// elm_core (see elm_commit_monitor_bind.sv). Every clock edge out of reset, each valid retire
// slot, oldest (slot 0) first, gives one line:
//   core   <hart>: <priv> 0x<pc, sign-extended from bit 39> (0x<instr>)[ x<rd> 0x<value>]
// The instruction is 4 hex digits for RVC, 8 otherwise. An integer register write
// (rd_we, !rd_fp, rd != 0) prints rd padded to two columns as Spike does, with the value
// rf_i[pdst] sampled at the edge of retirement (before that edge's register file update),
// through the SECDED decoder (a corrected single-bit error prints the corrected value); an FP
// register write prints f<rd> the same way from fp_rf_i[pdst][63:0].
// CSR state: the architectural CSR registers of the commit unit, sampled at the same edge.
// The last line of a retirement group ends with " ;" and the CSRs whose value changed since
// the last printed state ("c<number>_<name> 0x<value>"). A trap entry (applied at the end of
// the cycle in which csr_trap_i is high) prints "# trap <priv> ;" the next edge, with the
// cause, epc and tval registers of the mode it entered and every other changed CSR. The
// first edge out of each reset prints "# csr ;" with every CSR. A reset after the first one
// prints "# reset" (the comparison keeps the entries after the last one). Memory addresses
// are not printed.
// Log file: +commit_log=FILE; without it no log is written.
module elm_commit_monitor #(
    parameter int unsigned CommitWidth = 4,
    parameter int unsigned IntPhysRegs = 128,
    parameter int unsigned FpPhysRegs = 128,
    parameter type retire_t = elm_pkg::elm_retire_t
) (
    // clock and reset of the core
    input logic                         clk_i,
    input logic                         rst_ni,
    // hart ID printed in each line
    input logic [63:0]                  hart_id_i,
    // retire slots of the commit unit, slot 0 oldest
    input retire_t [CommitWidth-1:0]    retire_i,
    // integer physical register file storage (data [63:0], check bits [71:64])
`ifdef ELM_MON_RF_PACKED
    input logic [IntPhysRegs-1:0][71:0] rf_i,
    input logic [FpPhysRegs-1:0][71:0]  fp_rf_i,
`else
    input logic [71:0]                  rf_i[IntPhysRegs],
    // FP physical register file storage (same layout)
    input logic [71:0]                  fp_rf_i[FpPhysRegs],
`endif
    // architectural CSR state of the CSR file (read views: mstatus and sstatus as read,
    // epc with bit 0, the other registers zero-extended to 64 bits)
    input logic [1:0]                   priv_i,
    input logic [4:0]                   fflags_i,
    input logic [2:0]                   frm_i,
    input logic [63:0]                  mstatus_i,
    input logic [63:0]                  sstatus_i,
    input logic [63:0]                  medeleg_i,
    input logic [63:0]                  mideleg_i,
    input logic [63:0]                  mie_i,
    input logic [63:0]                  mip_i,
    input logic [63:0]                  mtvec_i,
    input logic [63:0]                  stvec_i,
    input logic [63:0]                  mscratch_i,
    input logic [63:0]                  sscratch_i,
    input logic [63:0]                  mepc_i,
    input logic [63:0]                  sepc_i,
    input logic [63:0]                  mcause_i,
    input logic [63:0]                  scause_i,
    input logic [63:0]                  mtval_i,
    input logic [63:0]                  stval_i,
    input logic [63:0]                  mcounteren_i,
    input logic [63:0]                  scounteren_i,
    input logic [63:0]                  menvcfg_i,
    input logic [63:0]                  senvcfg_i,
    input logic [63:0]                  satp_i,
    input elm_pkg::elm_pmp_state_t      pmp_i,
    // trap entry command to the CSR file in this cycle (state visible the next cycle)
    input logic                         csr_trap_i
);
  localparam int unsigned PcW = 40;
  localparam int unsigned DecimalRegPad = 10;

  int fd;
  longint unsigned n_retired;
  bit was_out_of_reset;

  initial begin
    string path;
    fd = 0;
    n_retired = 0;
    was_out_of_reset = 1'b0;
    if ($value$plusargs("commit_log=%s", path)) begin
      fd = $fopen(path, "w");
      if (fd == 0) $fatal(1, "elm_commit_monitor: cannot open +commit_log=%s", path);
    end
  end

  // Architectural value of each slot's destination register (single-bit errors corrected)
  logic [CommitWidth-1:0][63:0] slot_val;
  logic [CommitWidth-1:0][63:0] slot_fp_val;

  for (genvar k = 0; k < CommitWidth; k++) begin : gen_slot_dec
    logic [71:0] code;
    logic [7:0]  unused_syndrome;
    logic        unused_single;
    logic        unused_double;

    assign code = (int'(retire_i[k].pdst) < int'(IntPhysRegs)) ? rf_i[int'(retire_i[k].pdst)] : '1;

    elm_secded_72_64_dec u_dec (
        .code_i      (code),
        .data_o      (slot_val[k]),
        .syndrome_o  (unused_syndrome),
        .single_err_o(unused_single),
        .double_err_o(unused_double)
    );

    logic [71:0] fp_code;
    logic [7:0]  unused_fp_syndrome;
    logic        unused_fp_single;
    logic        unused_fp_double;

    assign fp_code = (int'(retire_i[k].pdst) < int'(FpPhysRegs)) ?
        fp_rf_i[int'(retire_i[k].pdst)] : '1;

    elm_secded_72_64_dec u_fp_dec (
        .code_i      (fp_code),
        .data_o      (slot_fp_val[k]),
        .syndrome_o  (unused_fp_syndrome),
        .single_err_o(unused_fp_single),
        .double_err_o(unused_fp_double)
    );
  end

  // ---------------------------------------------------------------------------------------
  // CSR views: one entry per CSR the log reports, numbered as Spike numbers them
  // ---------------------------------------------------------------------------------------
  localparam int unsigned NumPmp = elm_pkg::MaxPmpRegions;
  localparam int unsigned NumFixedViews = 28;
  localparam int unsigned NumViews = NumFixedViews + NumPmp;
  localparam int unsigned PmpCfgPerReg = 8;
  localparam int unsigned PmpAddrFirst = 'h3B0;
  localparam int unsigned PrivS = 1;
  localparam int unsigned MepcView = 22;
  localparam int unsigned McauseView = 23;
  localparam int unsigned MtvalView = 24;
  localparam int unsigned SepcView = 9;
  localparam int unsigned ScauseView = 10;
  localparam int unsigned StvalView = 11;

  logic [63:0] view_val[NumViews];
  logic [63:0] view_prev[NumViews];  // values last printed

  function automatic int unsigned view_addr(input int unsigned i);
    int unsigned a;
    case (i)
      0: a = 'h001;  // fflags
      1: a = 'h002;  // frm
      2: a = 'h003;  // fcsr
      3: a = 'h100;  // sstatus
      4: a = 'h104;  // sie
      5: a = 'h105;  // stvec
      6: a = 'h106;  // scounteren
      7: a = 'h10A;  // senvcfg
      8: a = 'h140;  // sscratch
      9: a = 'h141;  // sepc
      10: a = 'h142;  // scause
      11: a = 'h143;  // stval
      12: a = 'h144;  // sip
      13: a = 'h180;  // satp
      14: a = 'h300;  // mstatus
      15: a = 'h302;  // medeleg
      16: a = 'h303;  // mideleg
      17: a = 'h304;  // mie
      18: a = 'h305;  // mtvec
      19: a = 'h306;  // mcounteren
      20: a = 'h30A;  // menvcfg
      21: a = 'h340;  // mscratch
      22: a = 'h341;  // mepc
      23: a = 'h342;  // mcause
      24: a = 'h343;  // mtval
      25: a = 'h344;  // mip
      26: a = 'h3A0;  // pmpcfg0
      27: a = 'h3A2;  // pmpcfg2
      default: a = PmpAddrFirst + (i - NumFixedViews);  // pmpaddr0 ...
    endcase
    return a;
  endfunction

  function automatic string view_name(input int unsigned i);
    string n;
    case (i)
      0: n = "fflags";
      1: n = "frm";
      2: n = "fcsr";
      3: n = "sstatus";
      4: n = "sie";
      5: n = "stvec";
      6: n = "scounteren";
      7: n = "senvcfg";
      8: n = "sscratch";
      9: n = "sepc";
      10: n = "scause";
      11: n = "stval";
      12: n = "sip";
      13: n = "satp";
      14: n = "mstatus";
      15: n = "medeleg";
      16: n = "mideleg";
      17: n = "mie";
      18: n = "mtvec";
      19: n = "mcounteren";
      20: n = "menvcfg";
      21: n = "mscratch";
      22: n = "mepc";
      23: n = "mcause";
      24: n = "mtval";
      25: n = "mip";
      26: n = "pmpcfg0";
      27: n = "pmpcfg2";
      default: n = $sformatf("pmpaddr%0d", i - NumFixedViews);
    endcase
    return n;
  endfunction

  always_comb begin
    view_val[0]  = 64'(fflags_i);
    view_val[1]  = 64'(frm_i);
    view_val[2]  = 64'({frm_i, fflags_i});
    view_val[3]  = sstatus_i;
    view_val[4]  = mie_i & mideleg_i;
    view_val[5]  = stvec_i;
    view_val[6]  = scounteren_i;
    view_val[7]  = senvcfg_i;
    view_val[8]  = sscratch_i;
    view_val[9]  = sepc_i;
    view_val[10] = scause_i;
    view_val[11] = stval_i;
    view_val[12] = mip_i & mideleg_i;
    view_val[13] = satp_i;
    view_val[14] = mstatus_i;
    view_val[15] = medeleg_i;
    view_val[16] = mideleg_i;
    view_val[17] = mie_i;
    view_val[18] = mtvec_i;
    view_val[19] = mcounteren_i;
    view_val[20] = menvcfg_i;
    view_val[21] = mscratch_i;
    view_val[22] = mepc_i;
    view_val[23] = mcause_i;
    view_val[24] = mtval_i;
    view_val[25] = mip_i;
    for (int r = 0; r < 2; r++) begin
      view_val[26+r] = '0;
      for (int b = 0; b < int'(PmpCfgPerReg); b++) begin
        view_val[26+r][8*b+:8] = pmp_i[r*int'(PmpCfgPerReg)+b].cfg;
      end
    end
    for (int i = 0; i < int'(NumPmp); i++) begin
      view_val[int'(NumFixedViews)+i] = 64'(pmp_i[i].addr);
    end
  end

  // " c<number>_<name> 0x<value>" for every view that differs from the last printed value
  // (every view when all_views; the trap registers of the entered mode when trap_regs), and
  // record the printed values.
  function automatic string csr_changes(input bit all_views, input bit trap_regs);
    string s = " ;";
    for (int unsigned i = 0; i < NumViews; i++) begin
      bit forced;
      forced = trap_regs && ((priv_i == 2'(PrivS)) ?
          (i == SepcView || i == ScauseView || i == StvalView) :
          (i == MepcView || i == McauseView || i == MtvalView));
      if (all_views || forced || (view_val[i] !== view_prev[i])) begin
        s = {s, $sformatf(" c%0d_%s 0x%016h", view_addr(i), view_name(i), view_val[i])};
        view_prev[i] = view_val[i];
      end
    end
    return s;
  endfunction

  function automatic string fmt_line(input retire_t r, input logic [63:0] dec_val,
                                     input logic [63:0] dec_fp_val);
    string s;
    logic [63:0] pc = {{(64 - PcW) {r.pc[PcW-1]}}, r.pc};
    logic [63:0] val;
    s = $sformatf("core %3d: %0d 0x%016h ", hart_id_i, r.priv, pc);
    if (r.is_rvc) s = {s, $sformatf("(0x%04h)", r.instr[15:0])};
    else s = {s, $sformatf("(0x%08h)", r.instr)};
    if (r.rd_we && !r.rd_fp && r.rd != 5'd0) begin
      // out-of-range physical register numbers print as all ones (cannot match Spike)
      val = (int'(r.pdst) < int'(IntPhysRegs)) ? dec_val : '1;
      if (r.rd < 5'(DecimalRegPad)) s = {s, $sformatf(" x%0d  0x%016h", r.rd, val)};
      else s = {s, $sformatf(" x%0d 0x%016h", r.rd, val)};
    end
    if (r.rd_we && r.rd_fp) begin
      val = (int'(r.pdst) < int'(FpPhysRegs)) ? dec_fp_val : '1;
      if (r.rd < 5'(DecimalRegPad)) s = {s, $sformatf(" f%0d  0x%016h", r.rd, val)};
      else s = {s, $sformatf(" f%0d 0x%016h", r.rd, val)};
    end
    return s;
  endfunction

  bit csr_init_done;
  bit trap_pend;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (was_out_of_reset && fd != 0) $fdisplay(fd, "# reset");
      was_out_of_reset = 1'b0;
      csr_init_done = 1'b0;
      trap_pend = 1'b0;
    end else begin
      int last;
      string csr_s;
      was_out_of_reset = 1'b1;
      if (!csr_init_done) begin
        csr_s = csr_changes(1'b1, 1'b0);
        if (fd != 0) $fdisplay(fd, "# csr%s", csr_s);
        csr_init_done = 1'b1;
      end
      // A trap decided in the previous cycle: its CSR writes are visible now, and nothing
      // retired with it.
      if (trap_pend) begin
        csr_s = csr_changes(1'b0, 1'b1);
        if (fd != 0) $fdisplay(fd, "# trap %0d%s", priv_i, csr_s);
      end
      last = -1;
      for (int s = 0; s < int'(CommitWidth); s++) begin
        if (retire_i[s].valid) last = s;
      end
      for (int s = 0; s <= last; s++) begin
        if (retire_i[s].valid) begin
          string line;
          n_retired++;
          line = fmt_line(retire_i[s], slot_val[s], slot_fp_val[s]);
          if (s == last) line = {line, csr_changes(1'b0, 1'b0)};
          if (fd != 0) $fdisplay(fd, "%s", line);
        end
      end
      trap_pend = csr_trap_i;
    end
  end

  final begin
    $display("INFO %m: %0d instructions retired", n_retired);
    if (fd != 0) $fclose(fd);
  end

`ifndef SYNTHESIS
  // slots retire in order: a valid slot never follows an invalid one
  for (genvar s = 1; s < CommitWidth; s++) begin : gen_chk_slots
    a_slot_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     retire_i[s].valid |-> retire_i[s-1].valid)
    else $error("elm_commit_monitor: retire slot %0d valid after an invalid slot", s);
  end

  // a trap entry retires nothing in its decision cycle: its line follows the older group
  a_trap_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_trap_i |=> !retire_i[0].valid)
  else $error("elm_commit_monitor: retirement reported with a trap entry");
`endif

endmodule
