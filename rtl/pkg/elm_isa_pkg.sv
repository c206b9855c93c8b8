// elm_isa_pkg: RISC-V encodings used by the Elmwood core.
// Major opcodes, function fields, compressed quadrants, CSR addresses, exception and interrupt
// cause codes and privilege levels, as defined by The RISC-V Instruction Set Manual, Volume I
// (Unprivileged ISA), chapters "RV32I Base Integer Instruction Set", "RV64I", "M", "A", "F",
// "D", "C" and "Zicsr", and Volume II (Privileged Architecture), chapters "Machine-Level ISA"
// and "Supervisor-Level ISA". Pure constants: no logic, no configuration.
package elm_isa_pkg;

  // ---------------------------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned XLEN = 64;
  localparam int unsigned ILEN = 32;
  localparam int unsigned ArchRegW = 5;
  localparam int unsigned CsrAddrW = 12;

  // ---------------------------------------------------------------------------------------------
  // Major opcodes (instr[6:0])
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [6:0] {
    OpcLoad    = 7'b0000011,
    OpcLoadFp  = 7'b0000111,
    OpcMiscMem = 7'b0001111,
    OpcOpImm   = 7'b0010011,
    OpcAuipc   = 7'b0010111,
    OpcOpImm32 = 7'b0011011,
    OpcStore   = 7'b0100011,
    OpcStoreFp = 7'b0100111,
    OpcAmo     = 7'b0101111,
    OpcOp      = 7'b0110011,
    OpcLui     = 7'b0110111,
    OpcOp32    = 7'b0111011,
    OpcMadd    = 7'b1000011,
    OpcMsub    = 7'b1000111,
    OpcNmsub   = 7'b1001011,
    OpcNmadd   = 7'b1001111,
    OpcOpFp    = 7'b1010011,
    OpcBranch  = 7'b1100011,
    OpcJalr    = 7'b1100111,
    OpcJal     = 7'b1101111,
    OpcSystem  = 7'b1110011
  } opcode_e;

  // funct3 of branches
  localparam logic [2:0] F3Beq = 3'b000;
  localparam logic [2:0] F3Bne = 3'b001;
  localparam logic [2:0] F3Blt = 3'b100;
  localparam logic [2:0] F3Bge = 3'b101;
  localparam logic [2:0] F3Bltu = 3'b110;
  localparam logic [2:0] F3Bgeu = 3'b111;

  // funct3 of loads and stores (size in [1:0], unsigned in [2])
  localparam logic [2:0] F3Byte = 3'b000;
  localparam logic [2:0] F3Half = 3'b001;
  localparam logic [2:0] F3Word = 3'b010;
  localparam logic [2:0] F3Dword = 3'b011;
  localparam logic [2:0] F3ByteU = 3'b100;
  localparam logic [2:0] F3HalfU = 3'b101;
  localparam logic [2:0] F3WordU = 3'b110;

  // funct3 of OP / OP-IMM
  localparam logic [2:0] F3AddSub = 3'b000;
  localparam logic [2:0] F3Sll = 3'b001;
  localparam logic [2:0] F3Slt = 3'b010;
  localparam logic [2:0] F3Sltu = 3'b011;
  localparam logic [2:0] F3Xor = 3'b100;
  localparam logic [2:0] F3SrlSra = 3'b101;
  localparam logic [2:0] F3Or = 3'b110;
  localparam logic [2:0] F3And = 3'b111;

  // funct7 values of OP
  localparam logic [6:0] F7Base = 7'b0000000;
  localparam logic [6:0] F7Alt = 7'b0100000;
  localparam logic [6:0] F7MulDiv = 7'b0000001;

  // funct3 of MISC-MEM and SYSTEM
  localparam logic [2:0] F3Fence = 3'b000;
  localparam logic [2:0] F3FenceI = 3'b001;
  localparam logic [2:0] F3Priv = 3'b000;
  localparam logic [2:0] F3Csrrw = 3'b001;
  localparam logic [2:0] F3Csrrs = 3'b010;
  localparam logic [2:0] F3Csrrc = 3'b011;
  localparam logic [2:0] F3Csrrwi = 3'b101;
  localparam logic [2:0] F3Csrrsi = 3'b110;
  localparam logic [2:0] F3Csrrci = 3'b111;

  // Full encodings of the privileged instructions without operands
  localparam logic [31:0] InstrEcall = 32'h0000_0073;
  localparam logic [31:0] InstrEbreak = 32'h0010_0073;
  localparam logic [31:0] InstrMret = 32'h3020_0073;
  localparam logic [31:0] InstrSret = 32'h1020_0073;
  localparam logic [31:0] InstrWfi = 32'h1050_0073;
  localparam logic [6:0] F7SfenceVma = 7'b0001001;
  localparam logic [31:0] InstrNop = 32'h0000_0013;

  // funct5 of AMOs (instr[31:27])
  localparam logic [4:0] F5AmoAdd = 5'b00000;
  localparam logic [4:0] F5AmoSwap = 5'b00001;
  localparam logic [4:0] F5Lr = 5'b00010;
  localparam logic [4:0] F5Sc = 5'b00011;
  localparam logic [4:0] F5AmoXor = 5'b00100;
  localparam logic [4:0] F5AmoOr = 5'b01000;
  localparam logic [4:0] F5AmoAnd = 5'b01100;
  localparam logic [4:0] F5AmoMin = 5'b10000;
  localparam logic [4:0] F5AmoMax = 5'b10100;
  localparam logic [4:0] F5AmoMinu = 5'b11000;
  localparam logic [4:0] F5AmoMaxu = 5'b11100;

  // Compressed quadrants (parcel[1:0]); 2'b11 marks a 32-bit instruction
  localparam logic [1:0] RvcQ0 = 2'b00;
  localparam logic [1:0] RvcQ1 = 2'b01;
  localparam logic [1:0] RvcQ2 = 2'b10;
  localparam logic [1:0] NotRvc = 2'b11;

  // Well-known architectural registers
  localparam logic [4:0] RegZero = 5'd0;
  localparam logic [4:0] RegRa = 5'd1;
  localparam logic [4:0] RegSp = 5'd2;
  localparam logic [4:0] RegT0 = 5'd5;

  // ---------------------------------------------------------------------------------------------
  // Privilege levels
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    PrivU = 2'b00,
    PrivS = 2'b01,
    PrivM = 2'b11
  } priv_e;

  // ---------------------------------------------------------------------------------------------
  // Exception causes (mcause with interrupt bit clear)
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [4:0] {
    ExcInstrMisaligned = 5'd0,
    ExcInstrAccess     = 5'd1,
    ExcIllegalInstr    = 5'd2,
    ExcBreakpoint      = 5'd3,
    ExcLoadMisaligned  = 5'd4,
    ExcLoadAccess      = 5'd5,
    ExcStoreMisaligned = 5'd6,
    ExcStoreAccess     = 5'd7,
    ExcEcallU          = 5'd8,
    ExcEcallS          = 5'd9,
    ExcEcallM          = 5'd11,
    ExcInstrPage       = 5'd12,
    ExcLoadPage        = 5'd13,
    ExcStorePage       = 5'd15,
    ExcHwError         = 5'd19
  } exc_cause_e;

  // Interrupt causes (mcause with interrupt bit set); 16 is the platform bus-error interrupt
  typedef enum logic [4:0] {
    IrqSSoft   = 5'd1,
    IrqMSoft   = 5'd3,
    IrqSTimer  = 5'd5,
    IrqMTimer  = 5'd7,
    IrqSExt    = 5'd9,
    IrqMExt    = 5'd11,
    IrqBusErr  = 5'd16
  } irq_cause_e;

  // ---------------------------------------------------------------------------------------------
  // CSR addresses
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [11:0] {
    CsrFflags     = 12'h001,
    CsrFrm        = 12'h002,
    CsrFcsr       = 12'h003,
    CsrSstatus    = 12'h100,
    CsrSie        = 12'h104,
    CsrStvec      = 12'h105,
    CsrScounteren = 12'h106,
    CsrSenvcfg    = 12'h10A,
    CsrSscratch   = 12'h140,
    CsrSepc       = 12'h141,
    CsrScause     = 12'h142,
    CsrStval      = 12'h143,
    CsrSip        = 12'h144,
    CsrSatp       = 12'h180,
    CsrMstatus    = 12'h300,
    CsrMisa       = 12'h301,
    CsrMedeleg    = 12'h302,
    CsrMideleg    = 12'h303,
    CsrMie        = 12'h304,
    CsrMtvec      = 12'h305,
    CsrMcounteren = 12'h306,
    CsrMenvcfg    = 12'h30A,
    CsrMcountinhibit = 12'h320,
    CsrMhpmevent3 = 12'h323,
    CsrMhpmevent31 = 12'h33F,
    CsrMscratch   = 12'h340,
    CsrMepc       = 12'h341,
    CsrMcause     = 12'h342,
    CsrMtval      = 12'h343,
    CsrMip        = 12'h344,
    CsrPmpcfg0    = 12'h3A0,
    CsrPmpcfg2    = 12'h3A2,
    CsrPmpcfg14   = 12'h3AE,
    CsrPmpaddr0   = 12'h3B0,
    CsrPmpaddr63  = 12'h3EF,
    CsrMcycle     = 12'hB00,
    CsrMinstret   = 12'hB02,
    CsrMhpmcounter3 = 12'hB03,
    CsrMhpmcounter31 = 12'hB1F,
    CsrCycle      = 12'hC00,
    CsrTime       = 12'hC01,
    CsrInstret    = 12'hC02,
    CsrHpmcounter3 = 12'hC03,
    CsrHpmcounter31 = 12'hC1F,
    CsrMvendorid  = 12'hF11,
    CsrMarchid    = 12'hF12,
    CsrMimpid     = 12'hF13,
    CsrMhartid    = 12'hF14,
    CsrMconfigptr = 12'hF15
  } csr_addr_e;

  // Custom M-mode safety CSRs (custom read/write range 0x7C0-0x7FF): reserved for the safety
  // unit; the register chapter of the specification gives their fields.
  localparam logic [11:0] CsrErrSel = 12'h7C0;
  localparam logic [11:0] CsrErrInfo = 12'h7C1;
  localparam logic [11:0] CsrErrAddr = 12'h7C2;
  localparam logic [11:0] CsrErrSynd = 12'h7C3;
  localparam logic [11:0] CsrErrStatus = 12'h7C4;
  localparam logic [11:0] CsrErrFatalMask = 12'h7C5;
  localparam logic [11:0] CsrFaultInject = 12'h7C6;
  localparam logic [11:0] CsrBusTimeout = 12'h7C7;
  localparam logic [11:0] CsrWdogLimit = 12'h7C8;
  localparam logic [11:0] CsrSafeCtrl = 12'h7C9;

  // mstatus bit positions
  localparam int unsigned MstatusSie = 1;
  localparam int unsigned MstatusMie = 3;
  localparam int unsigned MstatusSpie = 5;
  localparam int unsigned MstatusUbe = 6;
  localparam int unsigned MstatusMpie = 7;
  localparam int unsigned MstatusSpp = 8;
  localparam int unsigned MstatusMppLo = 11;
  localparam int unsigned MstatusMppHi = 12;
  localparam int unsigned MstatusFsLo = 13;
  localparam int unsigned MstatusFsHi = 14;
  localparam int unsigned MstatusMprv = 17;
  localparam int unsigned MstatusSum = 18;
  localparam int unsigned MstatusMxr = 19;
  localparam int unsigned MstatusTvm = 20;
  localparam int unsigned MstatusTw = 21;
  localparam int unsigned MstatusTsr = 22;
  localparam int unsigned MstatusUxlLo = 32;
  localparam int unsigned MstatusSxlLo = 34;
  localparam int unsigned MstatusSd = 63;

  // satp modes
  localparam logic [3:0] SatpModeBare = 4'd0;
  localparam logic [3:0] SatpModeSv39 = 4'd8;

  // Floating-point rounding modes (frm and instr[14:12])
  typedef enum logic [2:0] {
    RmRne = 3'b000,
    RmRtz = 3'b001,
    RmRdn = 3'b010,
    RmRup = 3'b011,
    RmRmm = 3'b100,
    RmDyn = 3'b111
  } round_mode_e;

endpackage
