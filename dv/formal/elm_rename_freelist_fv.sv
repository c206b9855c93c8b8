// elm_rename_freelist_fv: SymbiYosys harness of elm_rename_freelist; its checker
// elm_rename_freelist_props is bound into it (elm_rename_freelist_props_bind.sv). Inputs are
// free within the checker's assumptions; reset is asserted in the first cycle and may be
// asserted again at any time.
module elm_rename_freelist_fv
  import elm_pkg::*;
#(
    parameter int unsigned Entries = 6,
    parameter int unsigned FirstPreg = 2,
    parameter int unsigned NumPop = 2,
    parameter int unsigned NumPush = 2,
    parameter int unsigned NumCkpt = 2,
    localparam int unsigned CntW = $clog2(Entries + 1),
    localparam int unsigned PopCntW = $clog2(NumPop + 1),
    localparam int unsigned CkptIdxW = (NumCkpt > 1) ? $clog2(NumCkpt) : 1
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic      [PopCntW-1:0]          pop_cnt_i,
    input logic                             ckpt_take_i,
    input logic      [CkptIdxW-1:0]         ckpt_idx_i,
    input logic      [PopCntW-1:0]          ckpt_pop_cnt_i,
    input logic                             restore_i,
    input logic      [CkptIdxW-1:0]         restore_idx_i,
    input logic                             flush_i,
    input logic      [NumPush-1:0]          push_en_i,
    input elm_preg_t [NumPush-1:0]          push_preg_i
);

  elm_preg_t [NumPop-1:0] pop_preg;
  logic      [CntW-1:0]   free_cnt;
  logic                   init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (!ckpt_take_i || (ckpt_pop_cnt_i <= pop_cnt_i));
    end
  end

  elm_rename_freelist #(
      .Entries  (Entries),
      .FirstPreg(FirstPreg),
      .NumPop   (NumPop),
      .NumPush  (NumPush),
      .NumCkpt  (NumCkpt)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pop_preg_o    (pop_preg),
      .free_cnt_o    (free_cnt),
      .pop_cnt_i     (pop_cnt_i),
      .ckpt_take_i   (ckpt_take_i),
      .ckpt_idx_i    (ckpt_idx_i),
      .ckpt_pop_cnt_i(ckpt_pop_cnt_i),
      .restore_i     (restore_i),
      .restore_idx_i (restore_idx_i),
      .flush_i       (flush_i),
      .push_en_i     (push_en_i),
      .push_preg_i   (push_preg_i)
  );

endmodule
