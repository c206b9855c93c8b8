// elm_exu_csr: CSR access of port 0 with the CSR file of the commit unit, registered in both
// directions, so that no path runs from E1 through the CSR file back into the write-back.
// Read (I1): a CSR uop in port 0's I1 packet sends its operation, address and write intent on
// csr_rd_req_o; the CSR file checks the access and registers the read data and the illegal
// flag, which the uop takes in E1 (csr_rsp_i, into its write-back register). A CSR uop issues
// only as the ROB head, so no older instruction changes a CSR after its read; a read has no
// side effect, so the read of a uop that a flush kills later is harmless.
// Write (E1 -> E2): the request with E1's write operand (bypassed rs1, or the immediate) is
// registered (csr_req_o) and the CSR file performs it in the next cycle, when the uop has not
// yet completed in the ROB. In that cycle csr_rd_req_o, not valid, carries the write's
// address, so that a set or clear reads the current value through the same read port.
// A write with an ECC-flagged operand is not performed: the uop is refetched (or takes the
// hardware-error exception) and must find the CSR unchanged. SFENCE.VMA takes the same path
// with its operands (rs1 in wdata, rs2 bits 15:0) and accesses no CSR.
// Latency: read data in E1 (one cycle after I1); the write one cycle after E1.
module elm_exu_csr
  import elm_pkg::*;
(
    // Clock and reset
    input  logic         clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Port 0, I1: issue packet
    input  logic         i1_valid_i,
    input  elm_uop_t     i1_uop_i,
    // Port 0, E1: live uop, bypassed operands, ECC flag of the rs1 operand
    input  logic         e1_live_i,
    input  elm_uop_t     e1_uop_i,
    input  logic [63:0]  op1_i,
    input  logic [63:0]  op2_i,
    input  logic         op1_flag_i,
    // To the CSR file: read request (I1) and registered write request (E2)
    output elm_csr_req_t csr_rd_req_o,
    output elm_csr_req_t csr_req_o
);

  // Request fields that depend on the uop alone (no operand): write intent, read, SFENCE.VMA.
  // The function reads a few fields of the uop (the callers' uops are used in full).
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic elm_csr_req_t req_of(input elm_uop_t u);
    elm_csr_req_t r;
    r         = '0;
    r.op      = elm_csr_op_e'(u.op);
    r.addr    = u.imm[11:0];
    r.write   = (elm_csr_op_e'(u.op) == CsrRw) || (u.rs1 != '0);
    r.read    = (elm_csr_op_e'(u.op) != CsrRw) || (u.rd != '0);
    r.rob_idx = u.rob_idx;
    if (u.sys == SysSfence) begin
      r.write          = 1'b0;
      r.read           = 1'b0;
      r.sfence         = 1'b1;
      r.sfence_by_addr = (u.rs1 != '0);
      r.sfence_by_asid = (u.rs2 != '0);
    end
    return r;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------
  // Write request: E1, registered
  // ---------------------------------------------------------------------------------------
  elm_csr_req_t wr_d;
  elm_csr_req_t wr_q;
  logic         wr_valid_q;

  always_comb begin
    wr_d       = req_of(e1_uop_i);
    wr_d.valid = e1_live_i && (e1_uop_i.fu == FuCsr);
    wr_d.wdata = (e1_uop_i.src1 == Src1Zimm) ? {59'b0, e1_uop_i.rs1} : op1_i;
    wr_d.write = wr_d.write && !op1_flag_i;
    if (e1_uop_i.sys == SysSfence) begin
      wr_d.sfence_asid = op2_i[15:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= wr_d.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_d.valid) begin
      wr_q <= wr_d;
    end
  end

  always_comb begin
    csr_req_o       = wr_q;
    csr_req_o.valid = wr_valid_q;
  end

  // ---------------------------------------------------------------------------------------
  // Read request: I1 (the uop's fields only), else the address of the write of this cycle
  // ---------------------------------------------------------------------------------------
  logic rd_valid;

  assign rd_valid = i1_valid_i && (i1_uop_i.fu == FuCsr);

  always_comb begin
    csr_rd_req_o = '0;
    if (rd_valid) begin
      csr_rd_req_o       = req_of(i1_uop_i);
      csr_rd_req_o.valid = 1'b1;
    end else if (wr_valid_q) begin
      csr_rd_req_o.addr = wr_q.addr;
    end
  end

  // Fields of the uops and operand bits that the CSR access does not use.
  logic unused_fields;
  assign unused_fields = (^i1_uop_i) ^ (^e1_uop_i) ^ (^op2_i[63:16]);

`ifndef SYNTHESIS
  logic         sva_rd_q1;    // read request one cycle before
  logic         sva_rd_q2;    // read request two cycles before
  logic [11:0]  sva_addr_q1;
  logic [11:0]  sva_addr_q2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_rd_q1 <= 1'b0;
      sva_rd_q2 <= 1'b0;
    end else begin
      sva_rd_q1 <= csr_rd_req_o.valid;
      sva_rd_q2 <= sva_rd_q1;
    end
  end

  always_ff @(posedge clk_i) begin
    sva_addr_q1 <= csr_rd_req_o.addr;
    sva_addr_q2 <= sva_addr_q1;
  end

  // A CSR uop in E1 was read in I1, and its write follows two cycles after that read.
  a_e1_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_d.valid |-> sva_rd_q1)
  else $error("elm_exu_csr: CSR uop in E1 without its read in I1");
  a_write_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_req_o.valid |-> sva_rd_q2 && (sva_addr_q2 == csr_req_o.addr))
  else $error("elm_exu_csr: CSR write without the read of the same address");
  // CSR uops are serializing: no second read while the first one's write is pending.
  a_one_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_rd_req_o.valid |-> !wr_d.valid && !csr_req_o.valid)
  else $error("elm_exu_csr: two CSR accesses overlap");
`endif

endmodule
