// elm_trig_csrs: the Sdtrig trigger CSRs (RISC-V Debug Specification, Sdtrig): tselect,
// tdata1, tdata2, tdata3 (reads 0, writes ignored) and tinfo, for NumTrig triggers.
// tdata1 types: 6 (mcontrol6) and 3 (icount); any other type written becomes 15 (no
// trigger), dmode kept. icount keeps hit, count, m, pending, s, u and action (1 only with
// dmode): ic_step_i with ic_en_i[i] (an instruction of an enabled mode retired, trapped or
// entered debug mode itself) decrements a non-zero count and sets pending as it reaches 0;
// hit_set_i (the trigger fired) sets hit and clears pending. The count of the instruction
// that wrote tdata1 is skipped (its write is performed before it retires), as the
// reference model counts an instruction before it executes. mcontrol6 keeps dmode (written
// in debug mode only), hit1, hit0, select, action (1 only with dmode, else 0), chain (0 on
// the last trigger), match (equal, NAPOT, GE, LT; other values become equal), m, s, u,
// execute, store and load; size reads 0 (address matches only: select 1, a data match, never
// matches). A trigger with dmode 1 ignores writes outside debug mode.
// cfg_o is the configuration of every trigger for elm_trig_match; hit_set_i sets hit0.
// Tcontrol 1: tcontrol with mte (3) and mpte (7), reset 0; a trap into M-mode (trap_m_i) sets
// mpte to mte and clears mte, MRET (mret_i) sets mte to mpte; mte_o gives mte. Tcontrol 0:
// no tcontrol (no hit), mte_o is 0.
// Latency: rdata_o combinational from addr_i; writes and hit updates at the next edge.
module elm_trig_csrs
  import elm_isa_pkg::*;
  import elm_pkg::*;
#(
    parameter int unsigned NumTrig  = 4,
    parameter bit          Tcontrol = 1'b0
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // CSR access (legality checked by the CSR file)
    input  logic          [CsrAddrW-1:0] addr_i,
    output logic                        hit_o,
    output logic          [63:0]        rdata_o,
    input  logic                        we_i,
    input  logic          [63:0]        wdata_i,
    input  logic                        dmode_i,    // debug mode: dmode writable
    // Configuration toward the match logic, hits from it
    output elm_trig_cfg_t [NumTrig-1:0] cfg_o,
    input  logic          [NumTrig-1:0] hit_set_i,
    // icount: an instruction counts (retired, trapped, entered debug mode) and for which
    input  logic                        ic_step_i,
    input  logic          [NumTrig-1:0] ic_en_i,
    // tcontrol: trap entry into M-mode, MRET, and mte toward the M-mode rule
    input  logic                        trap_m_i,
    input  logic                        mret_i,
    output logic                        mte_o
);

  if ((NumTrig < 1) || (NumTrig > MaxTriggers)) begin : gen_chk_num
    $fatal(1, "elm_trig_csrs: NumTrig must be 1 to MaxTriggers");
  end

  localparam int unsigned SelW = (NumTrig > 1) ? $clog2(NumTrig) : 1;
  // tinfo: version 1, types 3, 6 and 15
  localparam logic [63:0] TinfoValue = 64'h0000_0000_0100_8048;
  // tdata1 bits kept for mcontrol6 (besides type, dmode, action, chain and match): hit1 25,
  // hit0 22, select 21, m 6, s 4, u 3, execute 2, store 1, load 0
  localparam logic [58:0] Mc6Keep = 59'h000_0000_0260_005F;
  // icount: hit 24, count 23:10, m 9, pending 8, s 7, u 6 (action apart; vs, vu read 0)
  localparam logic [58:0] IcountKeep = 59'h000_0000_01FF_FFC0;
  localparam int unsigned Hit0 = 22;
  localparam int unsigned IcountHit = 24;
  localparam int unsigned IcountCountLo = 10;
  localparam int unsigned IcountCountW = 14;
  localparam int unsigned IcountM = 9;
  localparam int unsigned IcountPending = 8;
  localparam int unsigned IcountS = 7;
  localparam int unsigned IcountU = 6;

  localparam int unsigned TcMte = 3;
  localparam int unsigned TcMpte = 7;

  logic [SelW-1:0]  tsel_q;
  logic [3:0]       type_q [NumTrig];
  logic             dmode_q[NumTrig];
  logic [58:0]      data_q [NumTrig];  // tdata1[58:0]
  logic [63:0]      tdata2_q[NumTrig];

  logic        tc_mte_q;
  logic        tc_mpte_q;
  logic [63:0] tdata1_sel;
  assign tdata1_sel = {type_q[tsel_q], dmode_q[tsel_q], data_q[tsel_q]};

  always_comb begin
    hit_o   = 1'b1;
    rdata_o = '0;
    unique case (addr_i)
      CsrTselect: rdata_o = 64'(tsel_q);
      CsrTdata1:  rdata_o = tdata1_sel;
      CsrTdata2:  rdata_o = tdata2_q[tsel_q];
      CsrTdata3:  rdata_o = '0;
      CsrTinfo:   rdata_o = TinfoValue;
      default:    hit_o = 1'b0;
    endcase
    if (Tcontrol && (addr_i == CsrTcontrol)) begin
      hit_o           = 1'b1;
      rdata_o[TcMte]  = tc_mte_q;
      rdata_o[TcMpte] = tc_mpte_q;
    end
  end

  // tcontrol (Sdtrig): a trap into M-mode saves mte in mpte and clears it, MRET restores it.
  // A CSR write never comes in the cycle of a trap or an MRET (elm_csr_file checks it).
  if (Tcontrol) begin : gen_tcontrol
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tc_mte_q  <= 1'b0;
        tc_mpte_q <= 1'b0;
      end else if (trap_m_i) begin
        tc_mte_q  <= 1'b0;
        tc_mpte_q <= tc_mte_q;
      end else if (mret_i) begin
        tc_mte_q <= tc_mpte_q;
      end else if (we_i && (addr_i == CsrTcontrol)) begin
        tc_mte_q  <= wdata_i[TcMte];
        tc_mpte_q <= wdata_i[TcMpte];
      end
    end
  end else begin : gen_no_tcontrol
    assign tc_mte_q  = 1'b0;
    assign tc_mpte_q = 1'b0;
    logic unused_tc;
    assign unused_tc = ^{trap_m_i, mret_i};
  end

  assign mte_o = tc_mte_q;

  // Legal tdata1 value of a write to trigger i
  function automatic logic [63:0] legal_tdata1(logic [63:0] v, logic dm, logic last);
    logic [63:0] r;
    logic        dmode;
    dmode = dm && v[59];
    r = '0;
    r[59] = dmode;
    if (v[63:60] == TrigTypeMc6) begin
      r[63:60] = TrigTypeMc6;
      r[58:0] = v[58:0] & Mc6Keep;
      r[15:12] = ((v[15:12] == 4'd1) && dmode) ? 4'd1 : 4'd0;
      r[11] = v[11] && !last;
      r[10:7] = (v[10:7] <= 4'd3) ? v[10:7] : 4'd0;
    end else if (v[63:60] == TrigTypeIcount) begin
      r[63:60] = TrigTypeIcount;
      r[58:0] = v[58:0] & IcountKeep;
      r[5:0] = ((v[5:0] == 6'd1) && dmode) ? 6'd1 : 6'd0;
    end else begin
      r[63:60] = TrigTypeOff;
    end
    return r;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tsel_q <= '0;
    end else if (we_i && (addr_i == CsrTselect) && (wdata_i < 64'(NumTrig))) begin
      tsel_q <= SelW'(wdata_i);
    end
  end

  for (genvar i = 0; i < NumTrig; i++) begin : gen_trig
    logic        sel_wr;
    logic [63:0] wval;
    logic        ic_skip_q;  // tdata1 written: the writing instruction does not count
    logic [IcountCountW-1:0] ic_cnt;
    assign sel_wr = (tsel_q == SelW'(i)) && (!dmode_q[i] || dmode_i);
    assign wval   = legal_tdata1(wdata_i, dmode_i, i == NumTrig - 1);
    assign ic_cnt = data_q[i][IcountCountLo+:IcountCountW];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ic_skip_q <= 1'b0;
      end else if (we_i && (addr_i == CsrTdata1) && sel_wr) begin
        ic_skip_q <= 1'b1;
      end else if (ic_step_i) begin
        ic_skip_q <= 1'b0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        type_q[i]  <= TrigTypeOff;
        dmode_q[i] <= 1'b0;
        data_q[i]  <= '0;
      end else begin
        if (we_i && (addr_i == CsrTdata1) && sel_wr) begin
          type_q[i]  <= wval[63:60];
          dmode_q[i] <= wval[59];
          data_q[i]  <= wval[58:0];
        end else if (hit_set_i[i] && (type_q[i] == TrigTypeMc6)) begin
          data_q[i][Hit0] <= 1'b1;
        end else if (type_q[i] == TrigTypeIcount) begin
          if (hit_set_i[i]) begin
            data_q[i][IcountHit]     <= 1'b1;
            data_q[i][IcountPending] <= 1'b0;
          end
          if (ic_step_i && ic_en_i[i] && !ic_skip_q && (ic_cnt != '0)) begin
            data_q[i][IcountCountLo+:IcountCountW] <= ic_cnt - IcountCountW'(1);
            if (ic_cnt == IcountCountW'(1)) begin
              data_q[i][IcountPending] <= 1'b1;
            end
          end
        end
      end
    end

    // tdata2 is reset like tdata1: software and the debugger may read it before a write.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tdata2_q[i] <= '0;
      end else if (we_i && (addr_i == CsrTdata2) && sel_wr) begin
        tdata2_q[i] <= wdata_i;
      end
    end

    // NAPOT: the bits below and including the lowest zero of tdata2 are not compared.
    logic [63:0] napot_low;
    assign napot_low = tdata2_q[i] ^ (tdata2_q[i] + 64'd1);

    always_comb begin
      cfg_o[i]        = '0;
      cfg_o[i].exec   = (type_q[i] == TrigTypeMc6) && data_q[i][2] && !data_q[i][21];
      cfg_o[i].action = (data_q[i][15:12] == 4'd1);
      cfg_o[i].chain  = (type_q[i] == TrigTypeMc6) && data_q[i][11];
      cfg_o[i].match  = elm_trig_match_e'(data_q[i][8:7]);
      cfg_o[i].m      = data_q[i][6];
      cfg_o[i].s      = data_q[i][4];
      cfg_o[i].u      = data_q[i][3];
      cfg_o[i].icount = (type_q[i] == TrigTypeIcount);
      if (type_q[i] == TrigTypeIcount) begin
        cfg_o[i].action = (data_q[i][5:0] == 6'd1);
        cfg_o[i].m      = data_q[i][IcountM];
        cfg_o[i].s      = data_q[i][IcountS];
        cfg_o[i].u      = data_q[i][IcountU];
      end
      cfg_o[i].ic_pending = (type_q[i] == TrigTypeIcount) && data_q[i][IcountPending];
      cfg_o[i].ic_count   = (type_q[i] == TrigTypeIcount) && (ic_cnt != '0);
      cfg_o[i].tdata2 = tdata2_q[i];
      cfg_o[i].care   = ~napot_low;
      cfg_o[i].load   = (type_q[i] == TrigTypeMc6) && data_q[i][0] && !data_q[i][21];
      cfg_o[i].store  = (type_q[i] == TrigTypeMc6) && data_q[i][1] && !data_q[i][21];
    end
  end

`ifndef SYNTHESIS
  a_tsel_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(tsel_q) < NumTrig)
  else $error("elm_trig_csrs: tselect beyond the implemented triggers");
`endif

endmodule
