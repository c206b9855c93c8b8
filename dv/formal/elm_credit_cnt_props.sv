// elm_credit_cnt_props: properties of elm_credit_cnt, checked against a count of the credits
// outstanding at the receiver (taken and not yet returned).
// Each property is written twice: with FORMAL defined (SymbiYosys, dv/formal/elm_credit_cnt.sby)
// as an immediate assertion over registered history, otherwise as a concurrent assertion
// (bound to every elm_credit_cnt of the common-cell unit tests by elm_common_props_bind).
// Assumed of the environment (FORMAL only; the counter's own assertions check it in
// simulation): take_i <= credits_o, take_i <= MaxTake, give_i <= MaxGive, and the receiver
// returns only credits that are outstanding.
//   p_credits  credits_o + outstanding == MaxCredits (no credit lost or made)
//   p_avail    avail_o is high exactly when a credit is available
//   p_range    credits_o never exceeds MaxCredits
module elm_credit_cnt_props #(
    parameter int unsigned MaxCredits = 4,
    parameter int unsigned MaxTake = 1,
    parameter int unsigned MaxGive = 1,
    localparam int unsigned TakeW = $clog2(MaxTake + 1),
    localparam int unsigned GiveW = $clog2(MaxGive + 1),
    localparam int unsigned CntW = $clog2(MaxCredits + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [TakeW-1:0] take_i,
    input logic [GiveW-1:0] give_i,
    input logic [ CntW-1:0] credits_o,
    input logic             avail_o
);

  localparam int unsigned SumW = CntW + TakeW + GiveW + 1;

  logic [SumW-1:0] outstanding_q;
  logic            p_credits;
  logic            p_avail;
  logic            p_range;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + SumW'(take_i) - SumW'(give_i);
    end
  end

  assign p_credits = SumW'(credits_o) + outstanding_q == SumW'(MaxCredits);
  assign p_avail   = avail_o == (credits_o != '0);
  assign p_range   = SumW'(credits_o) <= SumW'(MaxCredits);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assume (SumW'(take_i) <= SumW'(credits_o));
      assume (SumW'(take_i) <= SumW'(MaxTake));
      assume (SumW'(give_i) <= SumW'(MaxGive));
      assume (SumW'(give_i) <= outstanding_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (p_credits);
      assert (p_avail);
      assert (p_range);
    end
  end
`else
  a_credits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_credits)
  else $error("elm_credit_cnt_props: credits plus outstanding differ from MaxCredits");

  a_avail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_avail)
  else $error("elm_credit_cnt_props: avail_o does not match credits_o");

  a_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_range)
  else $error("elm_credit_cnt_props: credits above MaxCredits");
`endif

endmodule
