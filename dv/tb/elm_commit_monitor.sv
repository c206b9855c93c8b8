// elm_commit_monitor: writes a commit log in Spike's --log-commits text format, bound into
// elm_core (see elm_commit_monitor_bind.sv). Every clock edge out of reset, each valid retire
// slot, oldest (slot 0) first, gives one line:
//   core   <hart>: <priv> 0x<pc, sign-extended from bit 39> (0x<instr>)[ x<rd> 0x<value>]
// The instruction is 4 hex digits for RVC, 8 otherwise. An integer register write
// (rd_we, !rd_fp, rd != 0) prints rd padded to two columns as Spike does, with the value
// rf_i[pdst] sampled at the edge of retirement (before that edge's register file update),
// as the architectural value: through the SECDED decoder, so that a single-bit error
// injected into the register prints the value the core corrects it to; an FP register write
// (rd_we, rd_fp) prints f<rd> the same way from fp_rf_i[pdst][63:0].
// Memory addresses are not printed (no source yet). A reset after
// the first one prints "# reset" (the comparison keeps the entries after the last one).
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
    input logic [FpPhysRegs-1:0][71:0]  fp_rf_i
`else
    input logic [71:0]                  rf_i[IntPhysRegs],
    // FP physical register file storage (same layout)
    input logic [71:0]                  fp_rf_i[FpPhysRegs]
`endif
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

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (was_out_of_reset && fd != 0) $fdisplay(fd, "# reset");
      was_out_of_reset = 1'b0;
    end else begin
      was_out_of_reset = 1'b1;
      for (int s = 0; s < int'(CommitWidth); s++) begin
        if (retire_i[s].valid) begin
          n_retired++;
          if (fd != 0) $fdisplay(fd, "%s", fmt_line(retire_i[s], slot_val[s], slot_fp_val[s]));
        end
      end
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
`endif

endmodule
