// elm_trig_match: match of one address against the Sdtrig triggers (RISC-V Debug
// Specification, Sdtrig, mcontrol6): equal, NAPOT, greater-or-equal and less-than compares
// of the whole 64-bit address with tdata2, the mode enables of the current privilege, the
// M-mode re-entry rule and chaining. Combinational (the user registers the result).
// Range 0 (execute): addr_i alone is compared. Range 1 (loads and stores): the access covers
// the bytes addr_i to addr_last_i and matches when any of them does (as the reference model
// checks every byte of an access): equal and NAPOT when the ranges overlap, GE when the last
// byte is at or above tdata2, LT when the first one is below it.
// M-mode rule: a trigger with action 0 (breakpoint exception) does not match in M-mode while
// mie_i is 0, so that a breakpoint cannot fire again inside its own M-mode handler: mie_i is
// mstatus.MIE (the specification's alternative to tcontrol, as on the reference model), or
// tcontrol.mte where the configuration builds tcontrol; likewise in S-mode while
// sstatus.SIE is 0 and medeleg delegates breakpoints to S-mode.
// Chaining: triggers i..j with chain set on i..j-1 fire together when each of them matches;
// the action is that of trigger j. hit lists the triggers that matched with their chain
// prefix matched too (as the reference model sets hit).
module elm_trig_match
  import elm_isa_pkg::*;
  import elm_pkg::*;
#(
    parameter int unsigned NumTrig = 4,
    parameter bit          Range   = 1'b0
) (
    input  elm_trig_cfg_t [NumTrig-1:0] cfg_i,
    input  priv_e                       priv_i,
    input  logic                        mie_i,     // M-mode rule: mstatus.MIE or tcontrol.mte
    input  logic                        sie_i,     // sstatus.SIE
    input  logic                        bp_deleg_i,  // medeleg delegates breakpoints
    input  logic          [63:0]        addr_i,
    input  logic          [63:0]        addr_last_i,  // Range 1: last byte of the access
    output elm_trig_res_t               res_o
);

  if ((NumTrig < 1) || (NumTrig > MaxTriggers)) begin : gen_chk_num
    $fatal(1, "elm_trig_match: NumTrig must be 1 to MaxTriggers");
  end

  logic [NumTrig-1:0] match;

  // Range 0 compares addr_i alone.
  logic unused_last;
  assign unused_last = ^addr_last_i;

  for (genvar i = 0; i < NumTrig; i++) begin : gen_trig
    logic mode_ok;
    logic cmp;
    always_comb begin
      unique case (priv_i)
        PrivM:   mode_ok = cfg_i[i].m && (cfg_i[i].action || mie_i);
        PrivS:   mode_ok = cfg_i[i].s && (cfg_i[i].action || sie_i || !bp_deleg_i);
        default: mode_ok = cfg_i[i].u;
      endcase
      if (Range) begin
        unique case (cfg_i[i].match)
          TrigMatchEq:
          cmp = (addr_i <= cfg_i[i].tdata2) && (addr_last_i >= cfg_i[i].tdata2);
          TrigMatchNapot:
          cmp = (addr_i <= (cfg_i[i].tdata2 | ~cfg_i[i].care)) &&
              (addr_last_i >= (cfg_i[i].tdata2 & cfg_i[i].care));
          TrigMatchGe: cmp = (addr_last_i >= cfg_i[i].tdata2);
          default:     cmp = (addr_i < cfg_i[i].tdata2);
        endcase
      end else begin
        unique case (cfg_i[i].match)
          TrigMatchEq:    cmp = (addr_i == cfg_i[i].tdata2);
          TrigMatchNapot: cmp = ((addr_i ^ cfg_i[i].tdata2) & cfg_i[i].care) == '0;
          TrigMatchGe:    cmp = (addr_i >= cfg_i[i].tdata2);
          default:        cmp = (addr_i < cfg_i[i].tdata2);
        endcase
      end
    end
    assign match[i] = cfg_i[i].exec && mode_ok && cmp;
  end

  // Chain resolution in trigger order.
  always_comb begin
    logic chain_ok;  // every earlier member of the current chain matched
    res_o    = '0;
    chain_ok = 1'b1;
    for (int i = 0; i < NumTrig; i++) begin
      if (chain_ok && match[i]) begin
        res_o.hit[i] = 1'b1;
        if (!cfg_i[i].chain && !res_o.fire) begin
          res_o.fire   = 1'b1;
          res_o.action = cfg_i[i].action;
        end
      end
      // A chain continues only while its members match; a trigger without chain starts a new
      // one after it.
      chain_ok = cfg_i[i].chain ? (chain_ok && match[i]) : 1'b1;
    end
  end

endmodule
