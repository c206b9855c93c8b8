// elm_dm_cmd: abstract command sequencer of the Debug Module. Turns an Access Register or
// Access Memory command, or a resume, into a short sequence of ordinary instructions fed one
// at a time in front of decode while the hart is halted (see the debug chapter for the
// sequences). s0 (and s1 for memory) are saved in dscratch0/dscratch1 and restored at the end,
// also after an exception of the sequence.
// Handshakes: start_i or resume_i (one-cycle pulses, only while idle) start a sequence;
// busy_o is high until the end_o pulse, which carries err_o (cmderr of the command: none,
// exception or bus). Feed: feed_valid_o with feed_instr_o is held until feed_taken_i (decode
// took it); the next one is fed after dbg_i.done reports its retirement or exception, the
// same one again after dbg_i.refeed (the commit unit flushed it for a refetch).
// Latency: one cycle to load each instruction, then decode to retirement of the core.
module elm_dm_cmd
  import elm_pkg::*;
  import elm_dbg_pkg::*;
(
    // Clock and reset; clear_i (dmactive low) returns to idle
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               clear_i,
    // Command start (checked by elm_dm) and resume
    input  logic               start_i,
    input  logic       [31:0]  cmd_i,
    input  logic               resume_i,
    input  logic               fencei_i,      // with resume_i: FENCE.I before DRET
    output logic               busy_o,        // a command or resume sequence runs
    output logic               end_o,         // pulse: the sequence ended
    output elm_cmderr_e        err_o,         // with end_o
    output logic               size64_o,      // the command moves 64 bits of arg0
    output logic               mem_write_o,   // pulse: an Access Memory write retired
    // Instruction feed toward decode and the commit unit's report
    output logic               feed_valid_o,
    output logic       [31:0]  feed_instr_o,
    input  logic               feed_taken_i,
    input  elm_dbg_rsp_t       dbg_i
);

  typedef enum logic [3:0] {
    KGprRd  = 4'd0,
    KGprWr  = 4'd1,
    KFprRd  = 4'd2,
    KFprWr  = 4'd3,
    KCsrRd  = 4'd4,
    KCsrWr  = 4'd5,
    KMemRd  = 4'd6,
    KMemWr  = 4'd7,
    KResume = 4'd8
  } kind_e;

  typedef enum logic [1:0] {
    StIdle = 2'd0,
    StLoad = 2'd1,  // instruction of step_q into instr_q
    StFeed = 2'd2,  // offered to decode
    StWait = 2'd3   // waiting for its retirement or exception
  } state_e;

  localparam int unsigned StepW = 4;
  typedef logic [StepW-1:0] step_t;

  state_e      state_q;
  state_e      state_d;
  kind_e       kind_q;
  kind_e       kind_d;
  step_t       step_q;
  step_t       step_d;
  logic [31:0] cmd_q;
  logic [31:0] instr_q;
  elm_cmderr_e err_q;
  elm_cmderr_e err_d;
  logic        end_d;

  // ---------------------------------------------------------------------------------------
  // Command fields (Abstract Commands: Access Register, Access Memory)
  // ---------------------------------------------------------------------------------------
  logic [ 2:0] size;      // aarsize / aamsize
  logic        postinc;   // aarpostincrement / aampostincrement (memory: in the sequence)
  logic [15:0] regno;
  logic [ 4:0] rnum;      // GPR or FPR number
  logic [11:0] csr;
  logic [11:0] save_csr;  // where s0 is saved: dscratch1 when the command accesses dscratch0
  logic        dbl;

  assign size     = cmd_q[22:20];
  assign postinc  = cmd_q[19];
  assign regno    = cmd_q[15:0];
  assign rnum     = regno[4:0];
  assign csr      = regno[11:0];
  assign save_csr = ((kind_q == KCsrRd) || (kind_q == KCsrWr)) && (csr == CsrDscratch0) ?
      CsrDscratch1 : CsrDscratch0;
  assign dbl      = (size == 3'd3);

  // The kind depends on cmdtype, write and regno only.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic kind_e cmd_kind(logic [31:0] c);
    if (c[31:24] == CmdAccessMem) begin
      return c[16] ? KMemWr : KMemRd;
    end else if (c[15:0] >= RegnoFprFirst) begin
      return c[16] ? KFprWr : KFprRd;
    end else if (c[15:0] >= RegnoGprFirst) begin
      return c[16] ? KGprWr : KGprRd;
    end
    return c[16] ? KCsrWr : KCsrRd;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------
  // Sequences: instruction of a step, last step, first restore step, the memory access step
  // ---------------------------------------------------------------------------------------
  logic [31:0] seq_instr;
  step_t       seq_last;
  step_t       seq_restore;  // an exception before this step jumps here (last + 1: none)
  step_t       seq_mem;      // step of the load or store (exception: bus error)

  always_comb begin
    seq_instr   = elm_isa_pkg::InstrNop;
    seq_last    = step_t'(3);
    seq_restore = step_t'(3);
    seq_mem     = '1;
    unique case (kind_q)
      KGprRd: begin
        seq_instr   = enc_csrw(CsrDdata0, rnum);
        seq_last    = '0;
        seq_restore = step_t'(1);
      end
      KGprWr: begin
        seq_instr   = enc_csrr(rnum, CsrDdata0);
        seq_last    = '0;
        seq_restore = step_t'(1);
      end
      KFprRd, KFprWr, KCsrRd, KCsrWr: begin
        unique case (step_q)
          step_t'(0): seq_instr = enc_csrw(save_csr, RegS0);
          step_t'(1): begin
            unique case (kind_q)
              KFprRd:  seq_instr = enc_fmv_xf(RegS0, rnum, dbl);
              KCsrRd:  seq_instr = enc_csrr(RegS0, csr);
              default: seq_instr = enc_csrr(RegS0, CsrDdata0);
            endcase
          end
          step_t'(2): begin
            unique case (kind_q)
              KFprWr:  seq_instr = enc_fmv_fx(rnum, RegS0, dbl);
              KCsrWr:  seq_instr = enc_csrw(csr, RegS0);
              default: seq_instr = enc_csrw(CsrDdata0, RegS0);
            endcase
          end
          default: seq_instr = enc_csrr(RegS0, save_csr);
        endcase
      end
      KMemRd, KMemWr: begin
        seq_last    = step_t'(8);
        seq_restore = step_t'(7);
        seq_mem     = (kind_q == KMemRd) ? step_t'(3) : step_t'(4);
        unique case (step_q)
          step_t'(0): seq_instr = enc_csrw(CsrDscratch0, RegS0);
          step_t'(1): seq_instr = enc_csrw(CsrDscratch1, RegS1);
          step_t'(2): seq_instr = enc_csrr(RegS0, CsrDdata1);
          step_t'(3): begin
            seq_instr = (kind_q == KMemRd) ? enc_load(RegS1, RegS0, size[1:0]) :
                enc_csrr(RegS1, CsrDdata0);
          end
          step_t'(4): begin
            seq_instr = (kind_q == KMemRd) ? enc_csrw(CsrDdata0, RegS1) :
                enc_store(RegS1, RegS0, size[1:0]);
          end
          step_t'(5): seq_instr = enc_addi(RegS0, RegS0, 12'(1 << size[1:0]));
          step_t'(6): seq_instr = enc_csrw(CsrDdata1, RegS0);
          step_t'(7): seq_instr = enc_csrr(RegS1, CsrDscratch1);
          default:    seq_instr = enc_csrr(RegS0, CsrDscratch0);
        endcase
      end
      default: begin
        // resume: FENCE.I (after a memory write in debug mode), then DRET
        seq_instr   = (step_q == '0) ? InstrFenceI : InstrDret;
        seq_last    = step_t'(1);
        seq_restore = step_t'(2);
      end
    endcase
  end

  // Next step: the address increment of Access Memory only with aampostincrement
  step_t step_next;
  always_comb begin
    step_next = step_q + step_t'(1);
    if (((kind_q == KMemRd) || (kind_q == KMemWr)) && !postinc && (step_q == step_t'(4))) begin
      step_next = step_t'(7);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    kind_d  = kind_q;
    step_d  = step_q;
    err_d   = err_q;
    end_d   = 1'b0;
    unique case (state_q)
      StIdle: begin
        if (start_i) begin
          state_d = StLoad;
          kind_d  = cmd_kind(cmd_i);
          step_d  = '0;
          err_d   = CmdErrNone;
        end else if (resume_i) begin
          state_d = StLoad;
          kind_d  = KResume;
          step_d  = fencei_i ? step_t'(0) : step_t'(1);
          err_d   = CmdErrNone;
        end
      end
      StLoad: state_d = StFeed;
      StFeed: begin
        if (feed_taken_i) begin
          state_d = StWait;
        end
      end
      default: begin
        if (dbg_i.refeed) begin
          // Flushed for a refetch (fetch is held in debug mode): the same step is fed again.
          state_d = StLoad;
        end else if (dbg_i.done) begin
          if (dbg_i.exc && (step_q < seq_restore)) begin
            err_d  = (step_q == seq_mem) ? CmdErrBus : CmdErrException;
            step_d = seq_restore;
          end else begin
            step_d = step_next;
          end
          if ((dbg_i.exc && (seq_restore > seq_last)) || (step_q >= seq_last)) begin
            state_d = StIdle;
            end_d   = 1'b1;
          end else begin
            state_d = StLoad;
          end
        end
      end
    endcase
    if (clear_i) begin
      state_d = StIdle;
      end_d   = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      kind_q  <= KGprRd;
      step_q  <= '0;
      err_q   <= CmdErrNone;
      end_o   <= 1'b0;
    end else begin
      state_q <= state_d;
      kind_q  <= kind_d;
      step_q  <= step_d;
      err_q   <= err_d;
      end_o   <= end_d;
    end
  end

  // Datapath: the command and the fed instruction
  always_ff @(posedge clk_i) begin
    if ((state_q == StIdle) && start_i) begin
      cmd_q <= cmd_i;
    end
    if (state_q == StLoad) begin
      instr_q <= seq_instr;
    end
  end

  assign busy_o       = (state_q != StIdle);
  assign err_o        = err_q;
  assign size64_o     = (kind_q == KMemRd) || (kind_q == KMemWr) ? dbl : (size != 3'd2);
  assign feed_valid_o = (state_q == StFeed);
  assign feed_instr_o = instr_q;
  assign mem_write_o  = (state_q == StWait) && dbg_i.done && !dbg_i.exc && (kind_q == KMemWr) &&
      (step_q == seq_mem);

  // Checked by elm_dm before the start: cmdtype, aamvirtual, transfer, postexec, write (in the
  // kind), regno bits above the FPRs; the halted state is elm_dm's concern.
  logic unused_cmd;
  assign unused_cmd = ^{cmd_q[31:23], cmd_q[18:16], regno[15:12], dbg_i.halted};

`ifndef SYNTHESIS
  a_feed_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      feed_valid_o && !feed_taken_i && !clear_i |=> feed_valid_o && $stable(
      feed_instr_o
  ))
  else $error("elm_dm_cmd: fed instruction dropped or changed before decode took it");

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (start_i || resume_i) |-> !busy_o)
  else $error("elm_dm_cmd: sequence started while busy");

  a_refeed_when_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dbg_i.refeed |-> (state_q == StWait) && !dbg_i.done || clear_i || !busy_o)
  else $error("elm_dm_cmd: refeed report without a fed instruction");

  a_done_when_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dbg_i.done |-> (state_q == StWait) || clear_i || !busy_o)
  else $error("elm_dm_cmd: completion report without a fed instruction");
`endif

endmodule
