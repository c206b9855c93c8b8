// elm_rename_ckpt: allocation and branch masks of the rename checkpoints.
// Each allocated checkpoint belongs to one unresolved branch (conditional branch or JALR)
// and keeps that branch's br_mask, the checkpoints older than it. A branch update frees its
// checkpoint; a mispredict also frees every younger checkpoint (those whose mask holds the
// mispredicted one), a correct resolution clears its bit from every mask. A commit flush
// frees all. active_o is the mask of every uop renamed in this cycle: all allocated
// checkpoints belong to older branches; the one resolved correctly this cycle is left out
// so that no new uop carries a freed bit. The free checkpoint offered for a take is the
// lowest free one at the start of the cycle (one freed in this cycle is reused next cycle).
// Latency: outputs from flops; updates at the clock edge.
module elm_rename_ckpt
  import elm_pkg::*;
#(
    parameter int unsigned NumCkpt = 8,
    localparam int unsigned CkptIdxW = (NumCkpt > 1) ? $clog2(NumCkpt) : 1
) (
    // Clock and reset
    input  logic                  clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Allocation (D1)
    output logic                  avail_o,      // a checkpoint is free
    output logic [CkptIdxW-1:0]   free_idx_o,   // the one a take allocates
    input  logic                  take_i,
    output elm_br_mask_t          active_o,     // br_mask of uops renamed this cycle
    // Branch resolution and commit flush
    input  logic                  upd_valid_i,
    input  logic                  upd_mispredict_i,
    input  logic [CkptIdxW-1:0]   upd_ckpt_i,
    input  logic                  flush_i
);

  if (NumCkpt > MaxCheckpoints) begin : gen_chk_ckpt
    $fatal(1, "elm_rename_ckpt: NumCkpt exceeds MaxCheckpoints");
  end

  logic [NumCkpt-1:0]                valid_q;
  logic [NumCkpt-1:0][NumCkpt-1:0]   mask_q;  // per checkpoint: older checkpoints

  // -----------------------------------------------------------------------------------------
  // Free checkpoint select: lowest free index
  // -----------------------------------------------------------------------------------------
  logic lzc_empty;

  elm_lzc #(
      .Width   (NumCkpt),
      .Trailing(1'b1)
  ) u_free_sel (
      .in_i   (~valid_q),
      .cnt_o  (free_idx_o),
      .empty_o(lzc_empty)
  );

  assign avail_o = !lzc_empty;

  // -----------------------------------------------------------------------------------------
  // Resolution, kill and take
  // -----------------------------------------------------------------------------------------
  logic [NumCkpt-1:0] upd_vec;  // checkpoint of this cycle's branch update
  logic [NumCkpt-1:0] kill_vec;  // its younger checkpoints, on a mispredict
  logic [NumCkpt-1:0] take_vec;
  logic [NumCkpt-1:0] valid_d;

  assign upd_vec = upd_valid_i ? (NumCkpt'(1) << upd_ckpt_i) : '0;
  assign take_vec = take_i ? (NumCkpt'(1) << free_idx_o) : '0;

  for (genvar k = 0; k < NumCkpt; k++) begin : gen_kill
    assign kill_vec[k] = upd_valid_i && upd_mispredict_i && mask_q[k][upd_ckpt_i];
  end

  always_comb begin
    active_o = '0;
    active_o[NumCkpt-1:0] = valid_q & ~upd_vec;
  end

  always_comb begin
    if (flush_i) begin
      valid_d = '0;
    end else begin
      valid_d = (valid_q & ~upd_vec & ~kill_vec) | take_vec;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  // Masks: a new checkpoint takes active_o; every mask drops the resolved checkpoint. Masks
  // of free checkpoints are not used.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
    end else begin
      for (int unsigned k = 0; k < NumCkpt; k++) begin
        if (take_vec[k]) begin
          mask_q[k] <= active_o[NumCkpt-1:0];
        end else if (upd_valid_i) begin
          mask_q[k] <= mask_q[k] & ~upd_vec;
        end
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_take_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      take_vec
  ) && ((take_vec & valid_q) == '0))
  else $error("elm_rename_ckpt: take of an allocated checkpoint");

  a_take_needs_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> avail_o)
  else $error("elm_rename_ckpt: take with no free checkpoint");

  a_no_take_on_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (flush_i || (upd_valid_i && upd_mispredict_i)) |-> !take_i)
  else $error("elm_rename_ckpt: take in a mispredict or flush cycle");

  a_update_allocated :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      upd_valid_i && !flush_i |-> valid_q[upd_ckpt_i])
  else $error("elm_rename_ckpt: branch update of a free checkpoint");

  // A checkpoint's mask names only allocated, older checkpoints and never itself
  for (genvar k = 0; k < NumCkpt; k++) begin : gen_chk_mask
    a_mask_allocated :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[k] |-> ((mask_q[k] & ~valid_q) == '0) && !mask_q[k][k])
    else $error("elm_rename_ckpt: mask names a free checkpoint or itself");
  end
`endif

endmodule
