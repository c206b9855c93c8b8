// elm_int_regfile: integer physical register file, Cfg.IntPhysRegs x 64 bits in flops, with
// a (72,64) SECDED code per register. Every write stores the data in rf_q[i][63:0] and the
// check bits of elm_secded_72_64_enc in rf_q[i][71:64]. Physical register 0 is the constant
// zero register: it reads zero and is never written (its code word is all zeros).
// Read ports forward a write of the same cycle (register read in I1 sees the result buses of
// I1). Each read of the array is checked by elm_secded_72_64_dec; the error flags go out for
// the error report, the data is used as read (no correction in the read path). The storage
// has no reset: a register not written since reset (written_q) reads zero and is not checked
// (one AND level after the read select). Scrub: the corrected word of the lowest read port
// with a single-bit error among rd_scrub_i (reads whose error may be reported) is held for
// one cycle (scrub_sel_o names its port) and written back at the end of that cycle when
// scrub_go_i says the error report of the cycle is that read's, unless a write port writes
// the register then (the newer value wins). An error that is not reported is not corrected:
// its register is read and checked again later.
// Injection: an armed inj_i flips one or two bits of the code word of the next write (to
// inj_i.idx, or any register with any_idx) on the lowest matching port; inj_done_o pulses.
// Latency: write at the end of the cycle; reads combinational. Handshake: none.
module elm_int_regfile
  import elm_pkg::*;
#(
    parameter elm_cfg_t    Cfg   = ElmCfgApplication,
    parameter int unsigned NumRd = 4,  // read ports
    parameter int unsigned NumWr = 2   // write ports (one per result bus)
) (
    // Clock
    input  logic                         clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Write ports (at most one write per register and cycle)
    input  logic      [NumWr-1:0]        we_i,
    input  elm_preg_t [NumWr-1:0]        waddr_i,
    input  logic      [NumWr-1:0][63:0]  wdata_i,
    // Read ports
    input  elm_preg_t [NumRd-1:0]        raddr_i,
    output logic      [NumRd-1:0][63:0]  rdata_o,
    // ECC check of each read (valid when the read returned array data of a nonzero register)
    output logic      [NumRd-1:0]        rd_checked_o,
    output logic      [NumRd-1:0]        rd_single_o,
    output logic      [NumRd-1:0]        rd_double_o,
    output logic      [NumRd-1:0][7:0]   rd_syndrome_o,
    // Scrub: reads that may be scrubbed; the port of the held word (reads of the last cycle)
    // and the write of it in this cycle (its error is reported now)
    input  logic      [NumRd-1:0]        rd_scrub_i,
    output logic      [NumRd-1:0]        scrub_sel_o,
    input  logic                         scrub_go_i,
    // Fault injection (one-shot, from the safety unit)
    input  elm_inj_t                     inj_i,
    output logic                         inj_done_o
);

  localparam int unsigned NumRegs = Cfg.IntPhysRegs;
  localparam int unsigned CodeW = 72;

  if (NumRegs < 2 || NumRegs > MaxPhysRegs) begin : gen_chk_regs
    $fatal(1, "elm_int_regfile: IntPhysRegs out of range");
  end

  logic [CodeW-1:0] rf_q[NumRegs];
  logic [NumWr-1:0][CodeW-1:0] wcode_raw;
  logic [NumWr-1:0][CodeW-1:0] wcode;
  logic [NumRd-1:0][63:0] rd_corr;

  for (genvar w = 0; w < NumWr; w++) begin : gen_enc
    elm_secded_72_64_enc u_enc (
        .data_i(wdata_i[w]),
        .code_o(wcode_raw[w])
    );
  end

  // Fault injection on the lowest write port that matches the armed index.
  logic [NumWr-1:0]  inj_hit;
  logic [NumWr-1:0]  inj_sel;
  logic [CodeW-1:0]  inj_mask;
  logic [7:0]        inj_pos;
  logic [6:0]        inj_pos2;

  assign inj_pos  = (inj_i.bitpos < 8'(CodeW)) ? inj_i.bitpos : 8'd0;
  assign inj_pos2 = (inj_pos == 8'(CodeW - 1)) ? 7'd0 : inj_pos[6:0] + 7'd1;

  always_comb begin
    inj_mask = '0;
    inj_mask[inj_pos[6:0]] = 1'b1;
    if (inj_i.dbl) begin
      inj_mask[inj_pos2] = 1'b1;
    end
    for (int unsigned w = 0; w < NumWr; w++) begin
      inj_hit[w] = inj_i.arm && we_i[w] && (waddr_i[w] != '0) &&
          (inj_i.any_idx || (16'(waddr_i[w]) == inj_i.idx));
    end
    inj_sel = inj_hit & ~(inj_hit - 1'b1);
    for (int unsigned w = 0; w < NumWr; w++) begin
      wcode[w] = wcode_raw[w] ^ (inj_sel[w] ? inj_mask : '0);
    end
  end

  assign inj_done_o = |inj_hit;

  // Scrub of a corrected single-bit error (one per cycle: the lowest candidate port), held
  // for the cycle of its error report
  logic             scrub_valid_q;
  logic [NumRd-1:0] scrub_sel_q;
  elm_preg_t        scrub_addr_q;
  logic [63:0]      scrub_data_q;
  logic [CodeW-1:0] scrub_code;
  logic             scrub_set;
  logic             scrub_wr;
  logic [NumRd-1:0] scrub_sel_d;
  elm_preg_t        scrub_addr_d;
  logic [63:0]      scrub_data_d;

  always_comb begin
    scrub_set    = 1'b0;
    scrub_sel_d  = '0;
    scrub_addr_d = '0;
    scrub_data_d = '0;
    for (int r = NumRd - 1; r >= 0; r--) begin
      if (rd_scrub_i[r] && rd_checked_o[r] && rd_single_o[r]) begin
        scrub_set    = 1'b1;
        scrub_sel_d  = '0;
        scrub_sel_d[r] = 1'b1;
        scrub_addr_d = raddr_i[r];
        scrub_data_d = rd_corr[r];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_valid_q <= 1'b0;
    end else begin
      scrub_valid_q <= scrub_set;
    end
  end

  always_ff @(posedge clk_i) begin
    if (scrub_set) begin
      scrub_sel_q  <= scrub_sel_d;
      scrub_addr_q <= scrub_addr_d;
      scrub_data_q <= scrub_data_d;
    end
  end

  assign scrub_sel_o = scrub_valid_q ? scrub_sel_q : '0;
  assign scrub_wr = scrub_valid_q && scrub_go_i;

  elm_secded_72_64_enc u_scrub_enc (
      .data_i(scrub_data_q),
      .code_o(scrub_code)
  );

  // Registers written since reset (the storage itself has no reset; reads are masked)
  logic [NumRegs-1:0] written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumRegs; i++) begin
        for (int unsigned w = 0; w < NumWr; w++) begin
          if (we_i[w] && (waddr_i[w] == PregW'(i))) begin
            written_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  // Storage: register 0 is constant; every other register takes the write port addressing it.
  for (genvar i = 0; i < NumRegs; i++) begin : gen_reg
    if (i == 0) begin : gen_zero
      assign rf_q[i] = '0;
    end else begin : gen_flop
      logic             we;
      logic [CodeW-1:0] wd;
      always_comb begin
        we = scrub_wr && (scrub_addr_q == PregW'(i));
        wd = scrub_code;
        for (int unsigned w = 0; w < NumWr; w++) begin
          if (we_i[w] && (waddr_i[w] == PregW'(i))) begin
            we = 1'b1;
            wd = wcode[w];
          end
        end
      end
      always_ff @(posedge clk_i) begin
        if (we) begin
          rf_q[i] <= wd;
        end
      end
    end
  end

  for (genvar r = 0; r < NumRd; r++) begin : gen_rd
    logic [CodeW-1:0] code;
    logic             written;
    logic             fwd;
    logic [63:0]      fwd_data;

    if (NumRegs < (1 << PregW)) begin : gen_range
      localparam int unsigned IdxW = $clog2(NumRegs);
      assign code = (raddr_i[r] < PregW'(NumRegs)) ? rf_q[raddr_i[r][IdxW-1:0]] : '0;
      assign written = (raddr_i[r] < PregW'(NumRegs)) && written_q[raddr_i[r][IdxW-1:0]];
    end else begin : gen_full
      assign code = rf_q[raddr_i[r]];
      assign written = written_q[raddr_i[r]];
    end

    always_comb begin
      fwd = 1'b0;
      fwd_data = '0;
      for (int unsigned w = 0; w < NumWr; w++) begin
        if (we_i[w] && (waddr_i[w] == raddr_i[r]) && (raddr_i[r] != '0)) begin
          fwd = 1'b1;
          fwd_data = wdata_i[w];
        end
      end
    end

    elm_secded_72_64_dec u_dec (
        .code_i      (code),
        .data_o      (rd_corr[r]),
        .syndrome_o  (rd_syndrome_o[r]),
        .single_err_o(rd_single_o[r]),
        .double_err_o(rd_double_o[r])
    );

    // A register not written since reset reads zero (its flops have no reset value).
    assign rdata_o[r] = fwd ? fwd_data : (code[63:0] & {64{written}});
    assign rd_checked_o[r] = !fwd && (raddr_i[r] != '0) && written;
  end

`ifndef SYNTHESIS
  a_scrub_sel_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(scrub_sel_o))
  else $error("elm_int_regfile: scrub held for two read ports");
  a_scrub_go_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_go_i |-> scrub_valid_q)
  else $error("elm_int_regfile: scrub write without a held word");
  for (genvar a = 0; a < NumWr; a++) begin : gen_sva_a
    for (genvar b = a + 1; b < NumWr; b++) begin : gen_sva_b
      a_one_writer :
      assert property (@(posedge clk_i)
          !(we_i[a] && we_i[b] && (waddr_i[a] == waddr_i[b]) && (waddr_i[a] != '0)))
      else $error("elm_int_regfile: two writes to one register in a cycle");
    end
  end
`endif

endmodule
