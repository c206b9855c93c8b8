// elm_credit_cnt: credit counter for credit-based flow control.
// Resets to MaxCredits. Each cycle the sender takes take_i credits (entries it sends) and
// the receiver returns give_i credits (entries it freed); credits_o is updated at the next
// edge: credits_q + give_i - take_i. A credit returned in a cycle cannot be taken in the
// same cycle (take_i must not exceed credits_o), so there is no give -> take path.
// Latency: one cycle from take/give to credits_o. avail_o is credits_o != 0 (flop compare).
// SVA: take_i <= credits_o, take_i <= MaxTake, give_i <= MaxGive, credits never exceed
// MaxCredits (a give that would overflow is a protocol error of the returning side).
module elm_credit_cnt #(
    parameter int unsigned MaxCredits = 4,
    parameter int unsigned MaxTake = 1,
    parameter int unsigned MaxGive = 1,
    localparam int unsigned TakeW = $clog2(MaxTake + 1),
    localparam int unsigned GiveW = $clog2(MaxGive + 1),
    localparam int unsigned CntW = $clog2(MaxCredits + 1)
) (
    // Clock and reset
    input  logic             clk_i,      // clock
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_ni,     // asynchronous reset, active low
    /* verilator lint_on SYNCASYNCNET */
    // Credit updates
    input  logic [TakeW-1:0] take_i,     // credits consumed this cycle
    input  logic [GiveW-1:0] give_i,     // credits returned this cycle
    // Status
    output logic [ CntW-1:0] credits_o,  // available credits
    output logic             avail_o     // at least one credit
);

  // Wide enough for credits + give before the subtract
  localparam int unsigned SumW = CntW + GiveW + 1;
  localparam logic [CntW-1:0] ResetCredits = CntW'(MaxCredits);

  if (MaxCredits < 1) begin : gen_chk_max
    $fatal(1, "elm_credit_cnt: MaxCredits must be at least 1");
  end
  if (MaxTake < 1 || MaxGive < 1) begin : gen_chk_take_give
    $fatal(1, "elm_credit_cnt: MaxTake and MaxGive must be at least 1");
  end

  logic [CntW-1:0] credits_q;
  logic [CntW-1:0] credits_d;
  logic [SumW-1:0] credits_sum;

  assign credits_sum = SumW'(credits_q) + SumW'(give_i) - SumW'(take_i);
  assign credits_d   = credits_sum[CntW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= ResetCredits;
    end else begin
      credits_q <= credits_d;
    end
  end

  assign credits_o = credits_q;
  assign avail_o   = (credits_q != '0);

`ifndef SYNTHESIS
  a_take_avail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) SumW'(take_i) <= SumW'(credits_q))
  else $error("elm_credit_cnt: more credits taken than available");

  // Range checks only where the port has codes above the maximum (else constant)
  if ((1 << TakeW) - 1 > MaxTake) begin : gen_chk_take
    a_take_max :
    assert property (@(posedge clk_i) disable iff (!rst_ni) take_i <= TakeW'(MaxTake))
    else $error("elm_credit_cnt: take_i above MaxTake");
  end

  if ((1 << GiveW) - 1 > MaxGive) begin : gen_chk_give
    a_give_max :
    assert property (@(posedge clk_i) disable iff (!rst_ni) give_i <= GiveW'(MaxGive))
    else $error("elm_credit_cnt: give_i above MaxGive");
  end

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      SumW'(take_i) <= SumW'(credits_q) |-> credits_sum <= SumW'(MaxCredits))
  else $error("elm_credit_cnt: credits would exceed MaxCredits");

  if ((1 << CntW) - 1 > MaxCredits) begin : gen_chk_range
    a_credit_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) credits_q <= ResetCredits)
    else $error("elm_credit_cnt: credits above MaxCredits");
  end
`endif

endmodule
