// elm_rst_sync: reset synchronizer, asynchronous assert and synchronous deassert.
// rst_no goes low immediately (asynchronously) when rst_ni goes low; after rst_ni rises,
// a one is shifted through Stages flops, so rst_no rises Stages clk_i edges later, aligned to
// clk_i (the deassertion meets recovery/removal timing in the clk_i domain).
// Latency: assert 0 cycles, deassert Stages cycles.
// Synthesis: the chain is a synchronizer (async_reg attribute).
module elm_rst_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,   // clock of the reset domain
    input  logic rst_ni,  // asynchronous reset input, active low
    output logic rst_no   // synchronized reset output, active low
);

  if (Stages < 2) begin : gen_chk_stages
    $fatal(1, "elm_rst_sync: Stages must be at least 2");
  end

  // synthesis attribute: synchronizer chain, do not retime or merge. The last stage is a
  // separate flop because it drives asynchronous resets while the others are data.
  (* async_reg = "true" *)
  logic [Stages-2:0] chain_q;
  // Downstream SVA disable iff samples this reset synchronously (simulation only).
  /* verilator lint_off SYNCASYNCNET */
  (* async_reg = "true" *)
  logic              rst_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q <= '0;
      rst_q   <= 1'b0;
    end else begin
      chain_q <= (Stages - 1)'({chain_q, 1'b1});
      rst_q   <= chain_q[Stages-2];
    end
  end

  assign rst_no = rst_q;

endmodule
