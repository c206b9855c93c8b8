// elm_fpu: floating-point unit (IEEE 754 binary32 and binary64, RISC-V F and D).
// Port P0: elm_fpu_fma, the four-stage fused multiply-add pipe (FMADD, FMSUB, FNMSUB, FNMADD,
// FMUL, FADD, FSUB); one operation a cycle; its response is valid four cycles after the
// request (request in cycle t, fma_rsp_o in t+4).
// Port P1: elm_fpu_misc, the three-stage add/convert/compare pipe (FADD, FSUB, sign
// injection, min/max, compares, classify, moves, conversions); one operation a cycle; misc_rsp_o
// three cycles after the request. FpDiv and FpSqrt requests on P1 go to elm_fpu_divsqrt
// instead: they are accepted only while div_busy_o is low; the divide/sqrt unit runs on its
// own and requests a write slot with div_wb_req_o (held until div_wb_gnt_i); its response
// div_rsp_o is valid two cycles after the grant, as for the integer divider.
// Kill: the mispredicted checkpoint of br_update_i and flush_i are registered here and applied
// in the next cycle: from then on every stage (the request and the output cycle included)
// drops a uop whose br_mask has that bit, or every uop after a flush. A response of the cycle
// of the resolution is not withdrawn (the ROB ignores completions of killed entries, and
// their consumers carry the same bit), so no result or bypass select depends on the resolving
// branch of its own cycle. A correct resolution clears its mask bit in its own cycle.
// fma_tag_o / misc_tag_o: the FP destination of next cycle's response, for the consumers'
// bypass select one cycle ahead of the data. Responses carry the updated br_mask.
// Latency: fma_rsp_o 4, misc_rsp_o 3, div_rsp_o 2 after div_wb_gnt_i.
// Handshake: P1 FpDiv/FpSqrt only while div_busy_o is low; div_wb_req_o/div_wb_gnt_i.
module elm_fpu
  import elm_pkg::*;
#(
    parameter elm_cfg_t Cfg   = ElmCfgApplication,
    parameter type      req_t = elm_fpu_req_t,
    parameter type      rsp_t = elm_fpu_rsp_t
) (
    // Clock and reset
    input  logic           clk_i,
    input  logic           rst_ni,
    // Port P0: fused multiply-add pipe
    input  req_t           fma_req_i,
    output rsp_t           fma_rsp_o,
    output elm_wakeup_t    fma_tag_o,
    // Port P1: add/convert/compare pipe, and FpDiv/FpSqrt to the divide/sqrt unit
    input  req_t           misc_req_i,
    output rsp_t           misc_rsp_o,
    output elm_wakeup_t    misc_tag_o,
    // Divide/sqrt unit: busy for the issue queue, write-slot handshake, result
    output logic           div_busy_o,
    output elm_wakeup_t    div_wb_req_o,
    input  logic           div_wb_gnt_i,
    output rsp_t           div_rsp_o,
    // Kill
    input  elm_br_update_t br_update_i,
    input  logic           flush_i
);

  // Registered kill: the mispredicted checkpoint (one-hot) and the flush of the previous cycle.
  // Only the kill leaves through a register; the clear of a correct resolution is a mask
  // update (no valid or select depends on it).
  elm_br_mask_t kill_mask_q;
  logic         kill_all_q;
  elm_br_mask_t clear_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_mask_q <= '0;
      kill_all_q  <= 1'b0;
    end else begin
      kill_mask_q <= (br_update_i.valid && br_update_i.mispredict) ?
          (elm_br_mask_t'(1) << br_update_i.ckpt) : '0;
      kill_all_q  <= flush_i;
    end
  end

  assign clear_mask = (br_update_i.valid && !br_update_i.mispredict) ?
      (elm_br_mask_t'(1) << br_update_i.ckpt) : '0;

  logic unused_br_fields;
  assign unused_br_fields = ^{br_update_i.rob_idx, br_update_i.taken, br_update_i.target,
                              br_update_i.pc, br_update_i.is_rvc, br_update_i.cf};

  // FpDiv and FpSqrt go to the divide/sqrt unit, every other P1 operation to the pipe.
  req_t misc_req;
  req_t div_req;
  logic is_divsqrt;

  assign is_divsqrt = (misc_req_i.op == FpDiv) || (misc_req_i.op == FpSqrt);
  always_comb begin
    misc_req = misc_req_i;
    misc_req.valid = misc_req_i.valid && !is_divsqrt;
    div_req = misc_req_i;
    div_req.valid = misc_req_i.valid && is_divsqrt;
  end

  elm_fpu_fma #(
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_fma (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i       (fma_req_i),
      .kill_mask_i (kill_mask_q),
      .kill_all_i  (kill_all_q),
      .clear_mask_i(clear_mask),
      .rsp_o       (fma_rsp_o),
      .tag_o       (fma_tag_o)
  );

  elm_fpu_misc #(
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_misc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i       (misc_req),
      .kill_mask_i (kill_mask_q),
      .kill_all_i  (kill_all_q),
      .clear_mask_i(clear_mask),
      .rsp_o       (misc_rsp_o),
      .tag_o       (misc_tag_o)
  );

  elm_fpu_divsqrt #(
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_divsqrt (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (div_req),
      .busy_o     (div_busy_o),
      .kill_mask_i (kill_mask_q),
      .kill_all_i  (kill_all_q),
      .clear_mask_i(clear_mask),
      .wb_req_o   (div_wb_req_o),
      .wb_gnt_i   (div_wb_gnt_i),
      .rsp_o      (div_rsp_o)
  );

  // The uop tag carried through the pipes must name every FP physical register.
  if ($bits(elm_preg_t) < $clog2(Cfg.FpPhysRegs)) begin : gen_chk_preg
    $fatal(1, "elm_fpu: pdst narrower than the FP physical register index");
  end

endmodule
