// elm_ras: speculative return-address stack of Cfg.RasEntries entries (flops, circular: an
// overflow overwrites the oldest entry). ptr_o names the top entry. F3 pushes the return
// address of a call and pops at a return. A restore (mispredict) sets the pointer and the top
// entry saved with the checkpoint, then applies the resolved instruction's own push or pop, all
// in one cycle; a restore has priority over an F3 operation of the same cycle.
// Latency: the new top is visible the cycle after an operation.
module elm_ras
  import elm_pkg::*;
  import elm_fe_pkg::*;
#(
    parameter elm_cfg_t Cfg = ElmCfgApplication
) (
    // Clock and reset
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // State
    output elm_pc_t              top_o,          // entry at the top
    output logic [RasPtrW-1:0]   ptr_o,          // top pointer
    // F3 update
    input  elm_ras_op_e          op_i,
    input  elm_pc_t              push_addr_i,
    // Restore from a checkpoint, then the resolved instruction's own operation
    input  logic                 restore_i,
    input  logic [RasPtrW-1:0]   restore_ptr_i,
    input  elm_pc_t              restore_top_i,
    input  elm_ras_op_e          restore_op_i,
    input  elm_pc_t              restore_push_addr_i
);

  localparam int unsigned Entries = Cfg.RasEntries;
  localparam int unsigned IdxW = $clog2(Entries);

  if ((Entries < 2) || ((1 << IdxW) != Entries) || (IdxW > RasPtrW)) begin : gen_chk_entries
    $fatal(1, "elm_ras: RasEntries must be a power of two between 2 and 2^RasPtrW");
  end

  typedef logic [IdxW-1:0] idx_t;

  elm_pc_t [Entries-1:0] stack_q;
  idx_t                  ptr_q;

  // Operation of the cycle: base pointer, optional write of the base entry, then push or pop.
  idx_t        base;
  elm_ras_op_e op;
  elm_pc_t     push_addr;
  idx_t        ptr_d;

  always_comb begin
    if (restore_i) begin
      base      = restore_ptr_i[IdxW-1:0];
      op        = restore_op_i;
      push_addr = restore_push_addr_i;
    end else begin
      base      = ptr_q;
      op        = op_i;
      push_addr = push_addr_i;
    end
    unique case (op)
      RasPush: ptr_d = base + IdxW'(1);
      RasPop:  ptr_d = base - IdxW'(1);
      default: ptr_d = base;
    endcase
  end

  // The entries are reset so that a return before any call predicts a known address.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q   <= '0;
      stack_q <= '0;
    end else begin
      ptr_q <= ptr_d;
      if (restore_i) begin
        stack_q[base] <= restore_top_i;
      end
      if (op == RasPush) begin
        stack_q[ptr_d] <= push_addr;
      end
    end
  end

  assign top_o = stack_q[ptr_q];
  assign ptr_o = RasPtrW'(ptr_q);

  logic unused_restore_ptr;

  assign unused_restore_ptr = ^restore_ptr_i;

`ifndef SYNTHESIS
  a_op_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_i inside {RasNone, RasPush, RasPop})
  else $error("elm_ras: undefined operation");
`endif

endmodule
