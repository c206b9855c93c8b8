// elm_fp_exu_f2i: FP-to-integer results of the misc pipe and their integer write slot.
// A misc response with an integer destination (conversions, moves, compares and classify to
// the integer file) enters an eight-entry circular buffer in response order; its oldest live
// entry requests the write slot of the integer multiplier/divider port (f2i_req_o, from the
// buffer's registers and the registered kill). A grant (f2i_gnt_i) pops the entry, whose
// result reaches the integer write-back register two cycles later (f2i_res_o); grants may
// come in consecutive cycles. The depth covers a uop per cycle: I1, EX, FpMiscLatency stages
// and one buffer entry are in flight at once.
// Admission: f2i_allow_o admits a new such uop in the FP issue unit only when every uop in
// flight (I1, EX and the misc stages after EX, counted in a shadow pipe) and every buffer
// entry fit the buffer, so that a response never finds it full.
// Kill: by the registered kill of the previous cycle (kill_mask_i one-hot, kill_all_i) in
// every stage; a killed entry stays as a dead entry and leaves from the head without a
// request. f2i_res_o also applies this cycle's kill (br_kill_i, flush_i), as the integer
// write-back has no kill of its own for it. The buffer empties on flush.
// Latency: response to request one cycle, grant to result two. Handshake: f2i_req/gnt.
module elm_fp_exu_f2i
  import elm_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication
) (
    // Clock and reset
    input  logic           clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Misc port: an FP-to-integer uop in I1, in EX (issued, live) and its response
    input  logic           i1_f2i_i,
    input  logic           ex_f2i_valid_i,
    input  logic           ex_f2i_live_i,
    input  elm_br_mask_t   ex_br_mask_i,
    input  elm_fpu_rsp_t   misc_rsp_i,
    // Write slot of the integer side: admission, request, grant and result
    output logic           f2i_allow_o,
    output elm_wakeup_t    f2i_req_o,
    input  logic           f2i_gnt_i,
    output elm_f2i_res_t   f2i_res_o,
    // Registered kill of the previous cycle, correct-branch clear, this cycle's kill
    input  elm_br_mask_t   kill_mask_i,
    input  logic           kill_all_i,
    input  elm_br_mask_t   clear_bit_i,
    input  logic           br_kill_i,
    input  elm_ckpt_t      br_ckpt_i,
    input  logic           flush_i
);

  localparam int unsigned F2iDepth = 8;
  localparam int unsigned F2iPtrW = 3;
  localparam int unsigned F2iShadow = FpMiscLatency;  // FPU stages after EX up to the response
  localparam int unsigned CntW = 4;

  if (!elm_cfg_fits(Cfg)) begin : gen_chk_cfg
    $fatal(1, "elm_fp_exu_f2i: configuration does not fit the shared struct widths");
  end
  if ((1 << F2iPtrW) != F2iDepth) begin : gen_chk_depth
    $fatal(1, "elm_fp_exu_f2i: buffer depth is not the pointer range");
  end

  function automatic logic killed(input elm_br_mask_t m, input logic kill, input elm_ckpt_t c,
                                  input logic flush);
    return flush || (kill && m[c]);
  endfunction

  function automatic logic dead(input elm_br_mask_t m, input elm_br_mask_t km, input logic ka);
    return ka || ((m & km) != '0);
  endfunction

  // ---------------------------------------------------------------------------------------
  // In-flight shadow of the misc pipe after EX
  // ---------------------------------------------------------------------------------------
  logic         [F2iShadow-1:0] sh_valid_q;  // f2i uops in the misc pipe after EX
  elm_br_mask_t [F2iShadow-1:0] sh_brm_q;
  logic                         f2i_in;      // a response for the integer file

  assign f2i_in = misc_rsp_i.valid && !misc_rsp_i.pdst_fp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sh_valid_q <= '0;
      sh_brm_q   <= '0;
    end else begin
      sh_valid_q[0] <= ex_f2i_live_i;
      sh_brm_q[0]   <= ex_br_mask_i & ~clear_bit_i;
      for (int unsigned d = 1; d < F2iShadow; d++) begin
        sh_valid_q[d] <= sh_valid_q[d-1] && !dead(sh_brm_q[d-1], kill_mask_i, kill_all_i);
        sh_brm_q[d]   <= sh_brm_q[d-1] & ~clear_bit_i;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Buffer: circular, in response order
  // ---------------------------------------------------------------------------------------
  elm_f2i_res_t [F2iDepth-1:0] buf_q;
  logic         [F2iPtrW:0]    head_q;
  logic         [F2iPtrW:0]    tail_q;
  logic         [F2iPtrW:0]    buf_cnt;
  elm_f2i_res_t                buf_head;
  logic                        head_live;
  logic                        pop;
  logic [CntW-1:0]             inflight;

  assign buf_cnt = tail_q - head_q;
  assign buf_head = buf_q[head_q[F2iPtrW-1:0]];
  assign head_live = (buf_cnt != '0) && buf_head.valid &&
      !dead(buf_head.br_mask, kill_mask_i, kill_all_i);
  assign pop = (buf_cnt != '0) && (f2i_gnt_i || !head_live);

  always_comb begin
    inflight = CntW'(i1_f2i_i) + CntW'(ex_f2i_valid_i);
    for (int unsigned d = 0; d < F2iShadow; d++) begin
      inflight = inflight + CntW'(sh_valid_q[d]);
    end
  end

  assign f2i_allow_o = (inflight + CntW'(buf_cnt)) < CntW'(F2iDepth);
  assign f2i_req_o = '{valid: head_live, pdst: buf_head.pdst, fp: 1'b0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      buf_q  <= '0;
    end else if (flush_i) begin
      head_q <= '0;
      tail_q <= '0;
      buf_q  <= '0;
    end else begin
      for (int unsigned e = 0; e < F2iDepth; e++) begin
        buf_q[e].br_mask <= buf_q[e].br_mask & ~clear_bit_i;
        if (dead(buf_q[e].br_mask, kill_mask_i, 1'b0)) begin
          buf_q[e].valid <= 1'b0;
        end
      end
      if (f2i_in) begin
        buf_q[tail_q[F2iPtrW-1:0]] <= '{valid: 1'b1, pdst: misc_rsp_i.pdst,
            data: misc_rsp_i.data, fflags: misc_rsp_i.fflags, rob_idx: misc_rsp_i.rob_idx,
            br_mask: misc_rsp_i.br_mask & ~clear_bit_i};
        tail_q <= tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Granted result: two cycles to the write-back register of the integer port
  // ---------------------------------------------------------------------------------------
  elm_f2i_res_t [1:0] gnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gnt_q <= '0;
    end else begin
      gnt_q[0] <= buf_head;
      gnt_q[0].valid <= f2i_gnt_i && head_live;
      gnt_q[0].br_mask <= buf_head.br_mask & ~clear_bit_i;
      gnt_q[1] <= gnt_q[0];
      gnt_q[1].valid <= gnt_q[0].valid && !dead(gnt_q[0].br_mask, kill_mask_i, kill_all_i);
      gnt_q[1].br_mask <= gnt_q[0].br_mask & ~clear_bit_i;
    end
  end

  // The integer write-back takes f2i_res_o without a kill of its own: this cycle's kill too.
  always_comb begin
    f2i_res_o = gnt_q[1];
    f2i_res_o.valid = gnt_q[1].valid && !dead(gnt_q[1].br_mask, kill_mask_i, kill_all_i) &&
        !killed(gnt_q[1].br_mask, br_kill_i, br_ckpt_i, flush_i);
    f2i_res_o.br_mask = gnt_q[1].br_mask & ~clear_bit_i;
  end

`ifndef SYNTHESIS
  a_f2i_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      f2i_in |-> (buf_cnt < (F2iPtrW + 1)'(F2iDepth)) || pop)
  else $error("elm_fp_exu_f2i: FP-to-integer buffer overflow");
  a_f2i_matches_shadow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) f2i_in |-> sh_valid_q[F2iShadow-1])
  else $error("elm_fp_exu_f2i: FP-to-integer response without a uop in flight");
  a_f2i_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) f2i_gnt_i |-> f2i_req_o.valid)
  else $error("elm_fp_exu_f2i: FP-to-integer grant without a request");
`endif

endmodule
