// elm_exu_branch: branch unit of integer port 0 (E1).
// Resolves conditional branches, JAL and JALR on the bypassed operands of E1: condition,
// taken, next pc (link, pc + imm prepared in I1, or the JALR sum) and the mispredict against
// the front end's prediction (direction, and target: the JALR sum or the I1 compare of
// pc + imm). A taken target (JALR sum, or the exact pc + imm of JAL and a branch, which the
// front end wraps in PcW bits) that is not a sign-extended PcW-bit address cannot be fetched:
// tgt_bad_o makes the uop complete with an instruction access fault whose tval is the whole
// target (tgt_addr_o); the commit unit retires it and then takes the fault at the target (a
// page fault when fetch is translated), as the fetch of that address would.
// Latency: br_update_o is registered, one cycle after E1 (the kill of every stage of the
// next cycle); tgt_bad_o and tgt_addr_o are combinational in E1. Handshake: none.
module elm_exu_branch
  import elm_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication
) (
    // Clock and reset
    input  logic           clk_i,
    input  logic           rst_ni,
    // E1: uop of port 0, live (not killed), bypassed operands
    input  logic           live_i,
    input  elm_uop_t       uop_i,
    input  logic    [63:0] op1_i,
    input  logic    [63:0] op2_i,
    // Values prepared in I1: pc + imm, link address, pc + imm equals the predicted target
    input  elm_pc_t        tgt_i,
    input  logic           tgt_sign_i,  // bit PcW of the exact pc + imm
    input  elm_pc_t        link_i,
    input  logic           tgt_ok_i,
    // Branch resolution (registered) and the target check of a taken uop (E1)
    output elm_br_update_t br_update_o,
    output logic           tgt_bad_o,
    output logic    [63:0] tgt_addr_o
);

  if (!elm_cfg_fits(Cfg)) begin : gen_chk_cfg
    $fatal(1, "elm_exu_branch: configuration does not fit the shared struct widths");
  end

  logic           br_is_jal;
  logic           br_is_jalr;
  logic           br_cond;
  logic           br_taken;
  logic [63:0]    jalr_sum;
  elm_pc_t        jalr_tgt;
  elm_pc_t        br_next_pc;
  logic           br_mispredict;
  elm_br_update_t br_update_d;
  elm_br_update_t br_update_q;
  logic           unused_jalr_lsb;
  logic           unused_uop;  // fields of the uop that the branch unit does not use

  assign br_is_jal = (elm_br_op_e'(uop_i.op) == BrJal);
  assign br_is_jalr = (elm_br_op_e'(uop_i.op) == BrJalr);
  assign jalr_sum = op1_i + {{32{uop_i.imm[31]}}, uop_i.imm};
  assign jalr_tgt = {jalr_sum[PcW-1:1], 1'b0};

  always_comb begin
    unique case (elm_br_op_e'(uop_i.op))
      BrEq:    br_cond = (op1_i == op2_i);
      BrNe:    br_cond = (op1_i != op2_i);
      BrLt:    br_cond = ($signed(op1_i) < $signed(op2_i));
      BrGe:    br_cond = ($signed(op1_i) >= $signed(op2_i));
      BrLtu:   br_cond = (op1_i < op2_i);
      BrGeu:   br_cond = (op1_i >= op2_i);
      default: br_cond = 1'b1;
    endcase
  end

  assign tgt_addr_o      = br_is_jalr ? {jalr_sum[63:1], 1'b0} :
      {{(64 - PcW) {tgt_sign_i}}, tgt_i};
  assign tgt_bad_o       = br_taken && !elm_pc_fits(tgt_addr_o);
  assign unused_jalr_lsb = jalr_sum[0];
  assign unused_uop      = ^uop_i;

  assign br_taken = br_is_jal || br_is_jalr || br_cond;
  assign br_next_pc = !br_taken ? link_i : (br_is_jalr ? jalr_tgt : tgt_i);
  assign br_mispredict = (br_taken != uop_i.pred_taken) ||
      (br_taken && (br_is_jalr ? (jalr_tgt != uop_i.pred_target) : !tgt_ok_i));

  always_comb begin
    br_update_d            = '0;
    br_update_d.valid      = live_i && (uop_i.fu == FuBr) && uop_i.needs_ckpt;
    br_update_d.ckpt       = uop_i.br_tag;
    br_update_d.rob_idx    = uop_i.rob_idx;
    br_update_d.mispredict = br_mispredict;
    br_update_d.taken      = br_taken;
    br_update_d.target     = br_next_pc;
    br_update_d.pc         = uop_i.pc;
    br_update_d.is_rvc     = uop_i.is_rvc;
    br_update_d.cf         = uop_i.cf;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      br_update_q <= '0;
    end else begin
      br_update_q <= br_update_d;
    end
  end

  assign br_update_o = br_update_q;

`ifndef SYNTHESIS
  // JAL has no checkpoint: the front end must have predicted it taken to pc + imm.
  a_jal_predicted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (live_i && (uop_i.fu == FuBr) && br_is_jal) |-> (uop_i.pred_taken && tgt_ok_i))
  else $error("elm_exu_branch: JAL with a wrong prediction");
  a_jal_no_ckpt :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (live_i && (uop_i.fu == FuBr) && br_is_jal) |-> !uop_i.needs_ckpt)
  else $error("elm_exu_branch: JAL with a checkpoint");
`endif

endmodule
