// elm_ls_commit_log: commit log of one core of the lockstep testbench, in Spike's
// --log-commits text format (the format of elm_commit_monitor, written for a top with two
// cores: each instance takes its file name from its own plusarg +<LogArg>=FILE, since the
// bound elm_commit_monitor of every elm_core would open one file twice). Each valid retire
// slot, oldest first, gives "core <hart>: <priv> 0x<pc> (0x<instr>)[ x<rd> 0x<value>]"; the
// register value is the SECDED-decoded array word at the edge of retirement. A reset after
// the first prints "# reset". Without the plusarg no log is written.
module elm_ls_commit_log #(
    parameter string       LogArg      = "commit_log",
    parameter int unsigned CommitWidth = 4,
    parameter int unsigned IntPhysRegs = 128,
    parameter int unsigned FpPhysRegs  = 128
) (
    input logic                                     clk_i,      // gated core clock
    input logic                                     rst_ni,     // reset of the core
    input logic                [63:0]               hart_id_i,
    input elm_pkg::elm_retire_t [CommitWidth-1:0]   retire_i,
    input logic                [71:0]               rf_i   [IntPhysRegs],
    input logic                [71:0]               fp_rf_i[FpPhysRegs]
);
  localparam int unsigned PcW = 40;

  int fd = 0;
  longint unsigned n_retired = 0;
  bit was_out_of_reset = 1'b0;

  initial begin
    string path;
    if ($value$plusargs({LogArg, "=%s"}, path)) begin
      fd = $fopen(path, "w");
      if (fd == 0) $fatal(1, "elm_ls_commit_log: cannot open +%s=%s", LogArg, path);
    end
  end

  logic [CommitWidth-1:0][63:0] int_val, fp_val;

  for (genvar k = 0; k < CommitWidth; k++) begin : gen_dec
    logic [71:0] int_code, fp_code;
    logic [7:0] unused_syn_i, unused_syn_f;
    logic unused_s_i, unused_d_i, unused_s_f, unused_d_f;
    assign int_code = (int'(retire_i[k].pdst) < int'(IntPhysRegs)) ?
        rf_i[int'(retire_i[k].pdst)] : '1;
    assign fp_code = (int'(retire_i[k].pdst) < int'(FpPhysRegs)) ?
        fp_rf_i[int'(retire_i[k].pdst)] : '1;
    elm_secded_72_64_dec u_dec_int (
        .code_i      (int_code),
        .data_o      (int_val[k]),
        .syndrome_o  (unused_syn_i),
        .single_err_o(unused_s_i),
        .double_err_o(unused_d_i)
    );
    elm_secded_72_64_dec u_dec_fp (
        .code_i      (fp_code),
        .data_o      (fp_val[k]),
        .syndrome_o  (unused_syn_f),
        .single_err_o(unused_s_f),
        .double_err_o(unused_d_f)
    );
  end

  function automatic string reg_field(input string kind, input logic [4:0] rd,
                                      input logic [63:0] val);
    // Spike pads a one-digit register number with one more space
    if (rd < 5'd10) return $sformatf(" %s%0d  0x%016h", kind, rd, val);
    return $sformatf(" %s%0d 0x%016h", kind, rd, val);
  endfunction

  function automatic string line(input elm_pkg::elm_retire_t r, input logic [63:0] iv,
                                 input logic [63:0] fv);
    string s;
    logic [63:0] pc = {{(64 - PcW) {r.pc[PcW-1]}}, r.pc};
    s = $sformatf("core %3d: %0d 0x%016h ", hart_id_i, r.priv, pc);
    s = {s, r.is_rvc ? $sformatf("(0x%04h)", r.instr[15:0]) : $sformatf("(0x%08h)", r.instr)};
    if (r.rd_we && !r.rd_fp && r.rd != 5'd0) begin
      s = {s, reg_field("x", r.rd, (int'(r.pdst) < int'(IntPhysRegs)) ? iv : '1)};
    end
    if (r.rd_we && r.rd_fp)
      s = {s, reg_field("f", r.rd, (int'(r.pdst) < int'(FpPhysRegs)) ? fv : '1)};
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
          if (fd != 0) $fdisplay(fd, "%s", line(retire_i[s], int_val[s], fp_val[s]));
        end
      end
    end
  end

  final begin
    $display("INFO %m: %0d instructions retired", n_retired);
    if (fd != 0) $fclose(fd);
  end

endmodule
