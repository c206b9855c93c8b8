// elm_dbg_pkg: debug run control definitions (RISC-V Debug Specification, External Debug
// Support 1.0): Debug Module register addresses and fields, the debug CSR numbers and dcsr
// fields, the types between the Debug Module and the commit unit, and the encoders of the
// instructions the abstract command sequencer feeds to decode.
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
  // Debug CSRs (Core Debug Registers); 0x7B4 and 0x7B5 shadow arg0 and arg1 (hartinfo).
  // dcsr.nmip (bit 3) and dcsr.stoptime (bit 9) read 0.
  // ---------------------------------------------------------------------------------------
  localparam logic [11:0] CsrDcsr = 12'h7B0;
  localparam logic [11:0] CsrDpc = 12'h7B1;
  localparam logic [11:0] CsrDscratch0 = 12'h7B2;
  localparam logic [11:0] CsrDscratch1 = 12'h7B3;
  localparam logic [11:0] CsrDdata0 = 12'h7B4;
  localparam logic [11:0] CsrDdata1 = 12'h7B5;

  // dcsr fields
  localparam int unsigned DcsrPrvLo = 0;
  localparam int unsigned DcsrStep = 2;
  localparam int unsigned DcsrMprven = 4;
  localparam int unsigned DcsrCauseLo = 6;
  localparam int unsigned DcsrStopcount = 10;
  localparam int unsigned DcsrStepie = 11;
  localparam int unsigned DcsrEbreaku = 12;
  localparam int unsigned DcsrEbreaks = 13;
  localparam int unsigned DcsrEbreakm = 15;
  localparam int unsigned DcsrDebugverLo = 28;
  localparam logic [3:0] DcsrDebugver = 4'd4;

  // dcsr.cause
  typedef enum logic [2:0] {
    DbgCauseNone     = 3'd0,
    DbgCauseEbreak   = 3'd1,
    DbgCauseTrigger  = 3'd2,
    DbgCauseHaltreq  = 3'd3,
    DbgCauseStep     = 3'd4,
    DbgCauseResethalt = 3'd5
  } elm_dbg_cause_e;

  // pc of every fed instruction
  localparam logic [PcW-1:0] DbgFeedPc = PcW'(40'h800);

  // ---------------------------------------------------------------------------------------
  // Debug Module <-> commit unit
  // ---------------------------------------------------------------------------------------
  // Halt requests toward the hart (levels).
  typedef struct packed {
    logic halt;        // dmcontrol.haltreq of the selected hart
    logic reset_halt;  // halt-on-reset pending since the last core reset
  } elm_dbg_req_t;

  // Hart state and fed-instruction completion toward the Debug Module.
  typedef struct packed {
    logic halted;      // debug mode
    logic done;        // pulse: the fed instruction retired or raised an exception
    logic exc;         // with done: it raised an exception (no trap was taken)
  } elm_dbg_rsp_t;

  // Write of a data CSR by a fed instruction.
  typedef struct packed {
    logic        valid;
    logic        idx;    // 0: arg0 (0x7B4), 1: arg1 (0x7B5)
    logic [63:0] wdata;
  } elm_dbg_data_wr_t;

  // ---------------------------------------------------------------------------------------
  // Trigger module (Sdtrig): CSRs and the configuration the match logic uses
  // ---------------------------------------------------------------------------------------
  localparam logic [11:0] CsrTselect = 12'h7A0;
  localparam logic [11:0] CsrTdata1 = 12'h7A1;
  localparam logic [11:0] CsrTdata2 = 12'h7A2;
  localparam logic [11:0] CsrTdata3 = 12'h7A3;
  localparam logic [11:0] CsrTinfo = 12'h7A4;

  // tdata1.type
  localparam logic [3:0] TrigTypeIcount = 4'd3;
  localparam logic [3:0] TrigTypeMc6 = 4'd6;
  localparam logic [3:0] TrigTypeOff = 4'd15;

  // tdata1 match (mcontrol6)
  typedef enum logic [1:0] {
    TrigMatchEq   = 2'd0,
    TrigMatchNapot = 2'd1,
    TrigMatchGe   = 2'd2,
    TrigMatchLt   = 2'd3
  } elm_trig_match_e;

  // One trigger as the match logic sees it (an execute-address mcontrol6 trigger).
  typedef struct packed {
    logic            exec;    // type mcontrol6 with execute set
    logic            action;  // 1: enter debug mode (dcsr.cause 2); 0: breakpoint exception
    logic            chain;   // the next trigger must match too
    elm_trig_match_e match;
    logic            m;
    logic            s;
    logic            u;
    logic [63:0]     tdata2;
    logic [63:0]     care;    // NAPOT: the address bits compared
  } elm_trig_cfg_t;

  // Result of matching one address against every trigger.
  typedef struct packed {
    logic                   fire;    // a chain of triggers fires
    logic                   action;  // of the last trigger of the firing chain
    logic [MaxTriggers-1:0] hit;     // triggers that matched (hit0 is set)
  } elm_trig_res_t;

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
  localparam logic [31:0] InstrDret = 32'h7B20_0073;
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
