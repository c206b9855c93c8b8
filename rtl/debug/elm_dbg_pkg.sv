// elm_dbg_pkg: definitions of the Debug Module (RISC-V Debug Specification, External Debug
// Support 1.0): its register addresses and fields, cmderr, and the encoders of the
// instructions the abstract command sequencer feeds to decode. The debug CSRs, the types
// between the Debug Module and the commit unit and the trigger types are in elm_pkg (commit
// section), as decode and the commit unit use them too.
package elm_dbg_pkg;

  import elm_pkg::*;

  // ---------------------------------------------------------------------------------------
  // Debug Module registers (Debug Module Registers)
  // ---------------------------------------------------------------------------------------
  localparam logic [DmiAddrW-1:0] DmData0 = 7'h04;
  localparam logic [DmiAddrW-1:0] DmData3 = 7'h07;
  localparam logic [DmiAddrW-1:0] DmControl = 7'h10;
  localparam logic [DmiAddrW-1:0] DmStatus = 7'h11;
  localparam logic [DmiAddrW-1:0] DmHartinfo = 7'h12;
  localparam logic [DmiAddrW-1:0] DmAbstractcs = 7'h16;
  localparam logic [DmiAddrW-1:0] DmCommand = 7'h17;
  localparam logic [DmiAddrW-1:0] DmAbstractauto = 7'h18;
  localparam logic [DmiAddrW-1:0] DmHaltsum0 = 7'h40;

  localparam int unsigned DmDataCount = 4;  // data0 to data3
  localparam logic [3:0] DmVersion = 4'd3;  // dmstatus.version: specification 1.0
  localparam int unsigned HartselW = 10;  // hartsello bits kept

  // abstractcs.cmderr
  typedef enum logic [2:0] {
    CmdErrNone      = 3'd0,
    CmdErrBusy      = 3'd1,
    CmdErrNotSupp   = 3'd2,
    CmdErrException = 3'd3,
    CmdErrHaltResume = 3'd4,
    CmdErrBus       = 3'd5
  } elm_cmderr_e;

  // command.cmdtype
  localparam logic [7:0] CmdAccessReg = 8'd0;
  localparam logic [7:0] CmdAccessMem = 8'd2;

  // Access Register regno ranges
  localparam logic [15:0] RegnoGprFirst = 16'h1000;
  localparam logic [15:0] RegnoFprFirst = 16'h1020;
  localparam logic [15:0] RegnoFprLast = 16'h103F;

  // ---------------------------------------------------------------------------------------
  // Instruction encoders of the fed sequences
  // ---------------------------------------------------------------------------------------
  localparam logic [6:0] OpcSys = 7'h73;
  localparam logic [6:0] OpcOpFp = 7'h53;
  localparam logic [6:0] OpcLoad = 7'h03;
  localparam logic [6:0] OpcStore = 7'h23;
  localparam logic [6:0] OpcOpImm = 7'h13;
  localparam logic [4:0] RegS0 = 5'd8;
  localparam logic [4:0] RegS1 = 5'd9;
  localparam logic [31:0] InstrFenceI = 32'h0000_100F;

  // csrrw x0, csr, rs1
  function automatic logic [31:0] enc_csrw(logic [11:0] csr, logic [4:0] rs1);
    return {csr, rs1, 3'b001, 5'd0, OpcSys};
  endfunction

  // csrrs rd, csr, x0
  function automatic logic [31:0] enc_csrr(logic [4:0] rd, logic [11:0] csr);
    return {csr, 5'd0, 3'b010, rd, OpcSys};
  endfunction

  // fmv.x.d / fmv.x.w rd, fs1
  function automatic logic [31:0] enc_fmv_xf(logic [4:0] rd, logic [4:0] fs1, logic dbl);
    return {6'b111000, dbl, 5'd0, fs1, 3'b000, rd, OpcOpFp};
  endfunction

  // fmv.d.x / fmv.w.x fd, rs1
  function automatic logic [31:0] enc_fmv_fx(logic [4:0] fd, logic [4:0] rs1, logic dbl);
    return {6'b111100, dbl, 5'd0, rs1, 3'b000, fd, OpcOpFp};
  endfunction

  // lbu/lhu/lwu/ld rd, 0(rs1) (size: log2 of the bytes): zero-extended into data0
  function automatic logic [31:0] enc_load(logic [4:0] rd, logic [4:0] rs1, logic [1:0] size);
    return {12'd0, rs1, (size != 2'd3), size, rd, OpcLoad};
  endfunction

  // sb/sh/sw/sd rs2, 0(rs1)
  function automatic logic [31:0] enc_store(logic [4:0] rs2, logic [4:0] rs1, logic [1:0] size);
    return {7'd0, rs2, rs1, 1'b0, size, 5'd0, OpcStore};
  endfunction

  // addi rd, rs1, imm
  function automatic logic [31:0] enc_addi(logic [4:0] rd, logic [4:0] rs1, logic [11:0] imm);
    return {imm, rs1, 3'b000, rd, OpcOpImm};
  endfunction

endpackage
