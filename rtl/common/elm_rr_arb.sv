// elm_rr_arb: round-robin arbiter, combinational grant.
// Two-half priority scheme: the requests at or above the priority pointer (masked half) are
// searched first for the lowest index; when none is pending there, the lowest unmasked request
// wins. The pointer is a thermometer mask held in flops; when advance_i is high and a grant is
// given (the grant was consumed), the mask moves to the requesters above the granted one.
// Fairness: a request held until granted is granted within N consumed grants.
// Latency: gnt_o/gnt_idx_o/valid_o are combinational from req_i (no cycle), the pointer
// update takes effect in the next cycle.
// SVA: gnt_o one-hot or zero, grant only to a requester, valid_o iff any request.
module elm_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    // Clock and reset
    input  logic            clk_i,      // clock
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic            rst_ni,     // asynchronous reset, active low
    /* verilator lint_on SYNCASYNCNET */
    // Requests
    input  logic [   N-1:0] req_i,      // request vector
    input  logic            advance_i,  // grant consumed: move the priority pointer
    // Grant
    output logic [   N-1:0] gnt_o,      // one-hot grant (zero when no request)
    output logic [IdxW-1:0] gnt_idx_o,  // index of the granted requester
    output logic            valid_o     // a grant is given
);

  if (N < 1) begin : gen_chk_n
    $fatal(1, "elm_rr_arb: N must be at least 1");
  end

  logic [N-1:0] mask_q;
  logic [N-1:0] mask_d;
  logic [N-1:0] req_masked;
  logic [N-1:0] gnt_masked;
  logic [N-1:0] gnt_unmasked;
  logic         any_masked;

  assign req_masked = req_i & mask_q;
  assign any_masked = |req_masked;

  // Lowest set bit of each half: x & -x
  assign gnt_masked   = req_masked & (~req_masked + 1'b1);
  assign gnt_unmasked = req_i & (~req_i + 1'b1);

  assign gnt_o   = any_masked ? gnt_masked : gnt_unmasked;
  assign valid_o = |req_i;

  // One-hot to index encoder
  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (gnt_o[i]) begin
        gnt_idx_o = gnt_idx_o | IdxW'(i);
      end
    end
  end

  // Next mask: all requesters strictly above the granted one (empty mask for the top one
  // selects the unmasked half next time, i.e. the pointer wraps to 0).
  always_comb begin
    mask_d = mask_q;
    if (advance_i && valid_o) begin
      mask_d[0] = 1'b0;
      for (int unsigned i = 1; i < N; i++) begin
        mask_d[i] = mask_d[i-1] | gnt_o[i-1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else begin
      mask_q <= mask_d;
    end
  end

`ifndef SYNTHESIS
  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o))
  else $error("elm_rr_arb: grant not one-hot");

  a_gnt_to_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0)
  else $error("elm_rr_arb: grant without request");

  a_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o == (gnt_o != '0))
  else $error("elm_rr_arb: valid_o does not match grant");
`endif

endmodule
