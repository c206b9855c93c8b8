// elm_dm_hart_model: model of the hart side of elm_dm for its unit testbench. Halts a few
// cycles after a halt request, takes fed instructions with a random ready, executes each
// after a random latency on its own register state (x, f and a set of CSRs) and reports it
// (data CSR write, then done, exc for an absent or read-only CSR), leaves debug mode on
// DRET. One in eight fed instructions other than DRET is first reported for a refeed instead
// (not executed, as the commit unit flushes a refetch in debug mode); the next instruction
// fed must then be the same one (an error stops the run). Instruction semantics are those of the
// RISC-V ISA for the instructions the Debug
// Module feeds (CSR accesses, fmv, loads, stores, addi, fence.i, dret).
module elm_dm_hart_model
  import elm_pkg::*;
  import elm_dbg_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  elm_dbg_req_t            dbg_req_i,
    output elm_dbg_rsp_t            dbg_rsp_o,
    input  logic                    feed_valid_i,
    input  logic             [31:0] feed_instr_i,
    output logic                    feed_taken_o,
    input  logic [1:0]       [63:0] data_i,
    output elm_dbg_data_wr_t        data_wr_o
);
  localparam logic [11:0] CsrAbsent = 12'h5C0;
  localparam logic [11:0] CsrReadOnly = 12'hF11;

  logic [63:0] x[32];
  logic [63:0] f[32];
  logic [63:0] csr[logic [11:0]];
  logic [63:0] mem[logic [63:0]];
  logic        halted;
  logic        accept;
  logic        busy;
  int          lat;
  int          halt_wait;
  logic [31:0] instr;
  logic        refed;        // the last instruction was reported for a refeed
  logic [31:0] refed_instr;
  int unsigned n_refeed;

  assign feed_taken_o = feed_valid_i && accept && halted && !busy && !took_q;

  initial begin
    foreach (x[i]) x[i] = (i == 0) ? 64'd0 : {$urandom, $urandom};
    foreach (f[i]) f[i] = {$urandom, $urandom};
    csr[12'h340] = 64'h1234_5678_9ABC_DEF0;
    csr[12'h300] = 64'h0000_000A_0000_2000;
    csr[CsrReadOnly] = 64'd0;
    csr[CsrDscratch0] = 64'd0;
    csr[CsrDscratch1] = 64'd0;
    halted = 1'b0;
    busy = 1'b0;
    halt_wait = -1;
    refed = 1'b0;
    n_refeed = 0;
  end

  function automatic logic [63:0] csr_read(logic [11:0] a, output logic exc);
    exc = 1'b0;
    if (a == CsrDdata0) return data_i[0];
    if (a == CsrDdata1) return data_i[1];
    if (!csr.exists(a)) begin
      exc = 1'b1;
      return '0;
    end
    return csr[a];
  endfunction

  // Execute one fed instruction; returns the exception flag
  task automatic execute(input logic [31:0] i, output logic exc);
    logic [ 4:0] rd = i[11:7];
    logic [ 4:0] rs1 = i[19:15];
    logic [11:0] imm = i[31:20];
    logic [63:0] v;
    logic [63:0] a;
    exc = 1'b0;
    data_wr_o = '0;
    if (i == InstrDret) begin
      halted = 1'b0;
    end else
    if (i == InstrFenceI) begin
    end else if (i[6:0] == OpcSys && i[14:12] == 3'b001) begin  // csrw imm, rs1
      if (imm == CsrDdata0 || imm == CsrDdata1) begin
        data_wr_o = '{valid: 1'b1, idx: (imm == CsrDdata1), wdata: x[rs1]};
      end else if (!csr.exists(imm) || imm == CsrReadOnly) begin
        exc = 1'b1;
      end else begin
        csr[imm] = x[rs1];
      end
    end else if (i[6:0] == OpcSys && i[14:12] == 3'b010) begin  // csrr rd, imm
      v = csr_read(imm, exc);
      if (!exc && rd != 0) x[rd] = v;
    end else if (i[6:0] == OpcOpFp && i[31:26] == 6'b111000) begin  // fmv.x.d / fmv.x.w
      if (rd != 0) x[rd] = i[25] ? f[rs1] : {{32{f[rs1][31]}}, f[rs1][31:0]};
    end else if (i[6:0] == OpcOpFp && i[31:26] == 6'b111100) begin  // fmv.d.x / fmv.w.x
      f[rd] = i[25] ? x[rs1] : {32'hFFFF_FFFF, x[rs1][31:0]};
    end else if (i[6:0] == OpcLoad) begin
      a = x[rs1];
      v = mem.exists(a) ? mem[a] : '0;
      if (rd != 0) x[rd] = v;
    end else if (i[6:0] == OpcStore) begin
      mem[x[rs1]] = x[i[24:20]];
    end else if (i[6:0] == OpcOpImm) begin
      if (rd != 0) x[rd] = x[rs1] + {{52{imm[11]}}, imm};
    end else begin
      $display("ERROR elm_dm_hart_model: instruction 0x%08h not expected", i);
      exc = 1'b1;
    end
  endtask

  // The DM works on the rising edge; the model samples a take at the rising edge (as a flop
  // would) and changes its outputs at the falling edge, so that no edge races.
  logic        took_q;
  logic [31:0] took_instr_q;

  always @(posedge clk_i) begin
    took_q <= feed_taken_o;
    took_instr_q <= feed_instr_i;
  end

  always @(negedge clk_i) begin
    if (!rst_ni) begin
      halted = 1'b0;
      busy = 1'b0;
      halt_wait = -1;
      dbg_rsp_o = '0;
      data_wr_o = '0;
      accept = 1'b0;
    end else begin
      automatic logic exc;
      dbg_rsp_o.done = 1'b0;
      dbg_rsp_o.exc = 1'b0;
      dbg_rsp_o.refeed = 1'b0;
      data_wr_o = '0;
      accept = ($urandom_range(0, 1) == 1);
      // halt a few cycles after a request that stays up
      if (!halted && (dbg_req_i.halt || dbg_req_i.reset_halt)) begin
        if (halt_wait < 0) halt_wait = $urandom_range(2, 6);
        else if (halt_wait == 0) begin
          halted = 1'b1;
          halt_wait = -1;
        end else halt_wait--;
      end else halt_wait = -1;
      if (took_q && !busy) begin
        instr = took_instr_q;
        if (refed && (instr != refed_instr)) begin
          $error("elm_dm_hart_model: 0x%08h fed after a refeed of 0x%08h", instr, refed_instr);
        end
        refed = 1'b0;
        busy = 1'b1;
        lat = $urandom_range(1, 4);
      end else if (busy) begin
        if (lat == 0) begin
          busy = 1'b0;
          if ((instr != InstrDret) && ($urandom_range(0, 7) == 0)) begin
            refed = 1'b1;
            refed_instr = instr;
            n_refeed++;
            dbg_rsp_o.refeed = 1'b1;
          end else begin
            execute(instr, exc);
            dbg_rsp_o.done = 1'b1;
            dbg_rsp_o.exc = exc;
          end
        end else lat--;
      end
      dbg_rsp_o.halted = halted;
    end
  end

  final $display("INFO elm_dm_hart_model: %0d refeeds", n_refeed);

endmodule
