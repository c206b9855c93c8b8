// elm_fe_restore: checkpointed front-end state and its restore on a mispredict. Keeps one
// copy of the front-end state (lookup history, branches before the instruction, return-stack
// pointer and top) per checkpoint, written by ckpt_take_i. For the resolving checkpoint of
// br_update_i it gives, in the same cycle: the saved state; the history after the resolved
// instruction (the saved history shifted by br_before zeros, then by the actual direction of a
// conditional branch); that history after the resumed packet on a resume-buffer hit (its
// branches, the last one taken when it is predicted taken); the return-stack operation to
// apply again (the resolved instruction's push or pop, else the resumed packet's). The F0
// restart address is selected in elm_fetch_pc from the target and the resume buffer.
// Latency: the state is written one cycle after ckpt_take_i; the outputs are combinational.
// Handshakes: none; a ckpt_take_i in a kill cycle (flush or mispredict) is ignored.
module elm_fe_restore
  import elm_pkg::*;
  import elm_fe_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication
) (
    // Clock and reset (the reset only disables the assertions: the state is datapath)
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Checkpoint taken by rename, ignored in a kill cycle
    input  elm_ckpt_take_t        ckpt_take_i,
    input  logic                  kill_i,
    // Branch resolution and the resume-buffer hit of the same cycle
    input  elm_br_update_t        br_update_i,
    input  logic                  rb_hit_i,
    input  elm_rb_data_t          rb_hit_data_i,
    // Restore
    output elm_fe_state_t         saved_o,            // state of the resolving checkpoint
    output logic     [GhistW-1:0] ghist_restored_o,   // after the resolved instruction
    output logic     [GhistW-1:0] ghist_resumed_o,    // ... and after the resumed packet
    output elm_ras_op_e           restore_op_o,
    output elm_pc_t               restore_push_addr_o
);

  localparam int unsigned Ckpts = Cfg.Checkpoints;
  localparam int unsigned CkptIdxW = $clog2(Ckpts);  // checkpoint tags are below Ckpts (SVA)

  if ((Ckpts < 2) || (Ckpts > MaxCheckpoints)) begin : gen_chk_ckpts
    $fatal(1, "elm_fe_restore: Checkpoints out of range");
  end

  elm_fe_state_t [Ckpts-1:0] ckpt_state_q;

  always_ff @(posedge clk_i) begin
    if (ckpt_take_i.valid && !kill_i) begin
      ckpt_state_q[ckpt_take_i.ckpt[CkptIdxW-1:0]] <= ckpt_take_i.fe_state;
    end
  end

  assign saved_o = ckpt_state_q[br_update_i.ckpt[CkptIdxW-1:0]];

  // The saved history is the packet's lookup history: the branches of the packet before the
  // resolved instruction (not taken) are shifted in first, then its own direction.
  logic [GhistW-1:0] ghist_before;

  assign ghist_before     = saved_o.ghist << saved_o.br_before;
  assign ghist_restored_o = (br_update_i.cf == CfBranch) ? {ghist_before[GhistW-2:0],
                                                            br_update_i.taken} : ghist_before;
  assign ghist_resumed_o  = rb_hit_i ? ((ghist_restored_o << rb_hit_data_i.n_br) |
                                        GhistW'(rb_hit_data_i.taken_is_br)) : ghist_restored_o;

  // Return-stack operation of the resolved instruction (or of the resumed packet)
  always_comb begin
    restore_op_o        = RasNone;
    restore_push_addr_o = br_update_i.pc + (br_update_i.is_rvc ? PcW'(2) : PcW'(4));
    if ((br_update_i.cf == CfCall) || (br_update_i.cf == CfCallInd)) begin
      restore_op_o = RasPush;
    end else if (br_update_i.cf == CfRet) begin
      restore_op_o = RasPop;
    end else if (rb_hit_i) begin
      restore_op_o        = rb_hit_data_i.ras_op;
      restore_push_addr_o = rb_hit_data_i.ras_push_addr;
    end
  end

  // Only the resolution fields that name the state and the restore are used here; of the
  // resumed packet only its history and stack fields.
  logic unused_bits;

  assign unused_bits = ^br_update_i.rob_idx ^ br_update_i.valid ^ br_update_i.mispredict ^
      ^br_update_i.target ^ ^rb_hit_data_i.pkt ^ rb_hit_data_i.straddle ^
      ^rb_hit_data_i.last_parcel ^ rb_hit_data_i.taken_is_ret ^ ^rb_hit_data_i.next_pc ^
      ckpt_take_i.rb_valid ^ ^ckpt_take_i.rb_idx;

`ifndef SYNTHESIS
  // The state is indexed by the low tag bits: a tag must name a checkpoint.
  a_ckpt_take_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ckpt_take_i.valid |-> (32'(ckpt_take_i.ckpt) < Ckpts))
  else $error("elm_fe_restore: checkpoint tag of ckpt_take not below Checkpoints");

  a_br_update_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      br_update_i.valid |-> (32'(br_update_i.ckpt) < Ckpts))
  else $error("elm_fe_restore: checkpoint tag of br_update not below Checkpoints");
`endif

endmodule
