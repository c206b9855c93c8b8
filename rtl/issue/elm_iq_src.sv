// elm_iq_src: readiness of one source operand of an issue-queue entry.
// Holds a ready bit and the load-speculation mask of the value: one bit per address pipe and
// age (cycles since that pipe's load wakeup, 1 to LdShadow). Bit (pipe p, age LdShadow) is
// resolved in the cycle that ldc_i[p] (the registered load cancel of the pipe) is valid: a
// cancelled source is not ready in that cycle and returns to waiting; otherwise the bit ages
// out. A not-ready source compares its register with the NumWb wakeup tags of the cycle and
// becomes ready in the next cycle with the wakeup's mask (already aged by the sender).
// Latency: a wakeup in cycle t gives rdy_o in t+1. Handshake: none.
module elm_iq_src
  import elm_pkg::*;
#(
    parameter int unsigned NumWb    = 4,  // wakeup tags per cycle
    parameter int unsigned NumPipes = 2,  // address pipes (load wakeup sources)
    parameter int unsigned NumLc    = 1,  // registered cancels of the previous cycle
    localparam int unsigned SpecW = LdShadow * NumPipes
) (
    // Clock and reset
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Register of this source (held in the entry)
    input  elm_preg_t                         preg_i,
    // Allocation
    input  logic                              alloc_i,
    input  logic                              alloc_rdy_i,
    input  logic          [SpecW-1:0]         alloc_spec_i,
    // Wakeups of this cycle (spec is the consumer's mask for the next cycle)
    input  logic          [NumWb-1:0]         wk_valid_i,
    input  elm_preg_t     [NumWb-1:0]         wk_pdst_i,
    input  logic          [NumWb-1:0][SpecW-1:0] wk_spec_i,
    // Registered load cancels, one per address pipe
    input  logic          [NumPipes-1:0]      ldc_i,
    // Cancels (busy-table withdrawals) of the previous cycle, registered; lc_need_i: the
    // entry's source reads a register of the cancels' class (from the entry's uop)
    input  logic                              lc_need_i,
    input  logic          [NumLc-1:0]         lc_valid_i,
    input  elm_preg_t     [NumLc-1:0]         lc_pdst_i,
    // State
    output logic                              rdy_o,   // usable for select in this cycle
    output logic          [SpecW-1:0]         spec_o   // mask of the value in this cycle
);

  if (LdShadow < 2) begin : gen_chk_shadow
    $fatal(1, "elm_iq_src: LdShadow must be at least 2");
  end
  if (NumLc < 1) begin : gen_chk_numlc
    $fatal(1, "elm_iq_src: NumLc must be at least 1");
  end

  logic             rdy_q;
  logic [SpecW-1:0] spec_q;
  logic             cancel_hit;
  logic             wk_hit;
  logic [SpecW-1:0] wk_spec;
  logic [SpecW-1:0] spec_aged;
  logic             new_q;     // allocated in the previous cycle
  logic             late_hit;  // withdrawn by a cancel of the allocation cycle

  always_comb begin
    cancel_hit = 1'b0;
    for (int unsigned p = 0; p < NumPipes; p++) begin
      cancel_hit |= spec_q[p*LdShadow+LdShadow-1] & ldc_i[p];
    end
  end

  // Ages advance by one; the oldest age leaves the mask (resolved without cancel).
  always_comb begin
    spec_aged = '0;
    for (int unsigned p = 0; p < NumPipes; p++) begin
      for (int unsigned a = 1; a < LdShadow; a++) begin
        spec_aged[p*LdShadow+a] = spec_q[p*LdShadow+a-1];
      end
    end
  end

  always_comb begin
    wk_hit  = 1'b0;
    wk_spec = '0;
    for (int unsigned w = 0; w < NumWb; w++) begin
      if (wk_valid_i[w] && (wk_pdst_i[w] == preg_i)) begin
        wk_hit = 1'b1;
        wk_spec |= wk_spec_i[w];
      end
    end
  end

  always_comb begin
    late_hit = 1'b0;
    for (int unsigned c = 0; c < NumLc; c++) begin
      late_hit |= lc_valid_i[c] && (lc_pdst_i[c] == preg_i);
    end
    late_hit &= new_q && lc_need_i;
  end

  assign rdy_o  = rdy_q && !cancel_hit && !late_hit;
  assign spec_o = spec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_q <= 1'b0;
    end else begin
      new_q <= alloc_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdy_q  <= 1'b0;
      spec_q <= '0;
    end else if (alloc_i) begin
      rdy_q  <= alloc_rdy_i;
      spec_q <= alloc_spec_i;
    end else if (rdy_o) begin
      spec_q <= spec_aged;
    end else if (wk_hit) begin
      rdy_q  <= 1'b1;
      spec_q <= wk_spec;
    end else begin
      rdy_q  <= 1'b0;
      spec_q <= '0;
    end
  end

endmodule
