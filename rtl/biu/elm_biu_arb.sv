// elm_biu_arb: bounded-priority grant of the BIU's clients onto the one free AXI ID of the
// cycle. Among the eligible clients (elig_i: valid, an ID free, room in the address and
// write-data buffers, not stopped) the lowest index wins; a client that has waited AgeMax
// cycles while valid is urgent, and urgent clients go first, in round-robin order among
// themselves (a fixed order would starve the last of them when IDs are scarce).
// Latency: none (the grant is combinational from elig_i and the age flops). Handshake: the
// grant is the client's ready; valid_i clears a client's age when it drops, gnt_o when taken.
// SVA: grant one-hot and only to an eligible client.
module elm_biu_arb #(
    parameter int unsigned NumCli = 4,
    parameter int unsigned AgeW   = 3,  // waiting cycles before a client is urgent: 2^AgeW-1
    localparam int unsigned CliW = (NumCli > 1) ? $clog2(NumCli) : 1
) (
    // Clock and reset
    input  logic              clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Clients, in priority order (index 0 first)
    input  logic [NumCli-1:0] valid_i,     // request presented (age counting)
    input  logic [NumCli-1:0] elig_i,      // request that can be granted in this cycle
    // Grant (at most one)
    output logic [NumCli-1:0] gnt_o,
    output logic [  CliW-1:0] gnt_idx_o
);

  localparam logic [AgeW-1:0] AgeMax = '1;

  if (NumCli < 2) begin : gen_chk_cli
    $fatal(1, "elm_biu_arb: NumCli must be at least 2");
  end
  if (AgeW < 1) begin : gen_chk_age
    $fatal(1, "elm_biu_arb: AgeW must be at least 1");
  end

  logic [NumCli-1:0][AgeW-1:0] age_q;
  logic [NumCli-1:0]           urgent;
  logic [NumCli-1:0]           urgent_gnt;
  logic [  CliW-1:0]           urgent_idx;
  logic                        urgent_any;
  logic [NumCli-1:0]           fixed_gnt;
  logic [  CliW-1:0]           fixed_idx;

  always_comb begin
    for (int unsigned c = 0; c < NumCli; c++) begin
      urgent[c] = elig_i[c] && (age_q[c] == AgeMax);
    end
  end

  elm_rr_arb #(
      .N(NumCli)
  ) u_urgent_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (urgent),
      .advance_i(urgent_any),
      .gnt_o    (urgent_gnt),
      .gnt_idx_o(urgent_idx),
      .valid_o  (urgent_any)
  );

  // Fixed order, lowest index first
  always_comb begin
    fixed_gnt = '0;
    fixed_idx = '0;
    for (int c = NumCli - 1; c >= 0; c--) begin
      if (elig_i[c]) begin
        fixed_gnt    = '0;
        fixed_gnt[c] = 1'b1;
        fixed_idx    = CliW'(c);
      end
    end
  end

  assign gnt_o     = urgent_any ? urgent_gnt : fixed_gnt;
  assign gnt_idx_o = urgent_any ? urgent_idx : fixed_idx;

  // Age counters: count cycles of waiting, saturate, clear on grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCli; c++) begin
        if (!valid_i[c] || gnt_o[c]) begin
          age_q[c] <= '0;
        end else if (age_q[c] != AgeMax) begin
          age_q[c] <= age_q[c] + 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o))
  else $error("elm_biu_arb: grant not one-hot");

  a_gnt_elig :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~elig_i) == '0)
  else $error("elm_biu_arb: grant to a client that is not eligible");

  a_gnt_idx :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o != '0) |-> gnt_o[gnt_idx_o])
  else $error("elm_biu_arb: grant index does not match the grant");

  a_elig_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (elig_i & ~valid_i) == '0)
  else $error("elm_biu_arb: eligible client without a request");
`endif

endmodule
