// elm_credit_cnt_fv: SymbiYosys harness of elm_credit_cnt with elm_credit_cnt_props. Inputs
// are free within the assumptions of the properties; reset is asserted in the first cycle
// and may be asserted again at any time.
module elm_credit_cnt_fv #(
    parameter int unsigned MaxCredits = 3,
    parameter int unsigned MaxTake = 2,
    parameter int unsigned MaxGive = 2,
    localparam int unsigned TakeW = $clog2(MaxTake + 1),
    localparam int unsigned GiveW = $clog2(MaxGive + 1),
    localparam int unsigned CntW = $clog2(MaxCredits + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [TakeW-1:0] take_i,
    input logic [GiveW-1:0] give_i
);

  logic [CntW-1:0] credits;
  logic            avail;
  logic            init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  elm_credit_cnt #(
      .MaxCredits(MaxCredits),
      .MaxTake   (MaxTake),
      .MaxGive   (MaxGive)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .take_i   (take_i),
      .give_i   (give_i),
      .credits_o(credits),
      .avail_o  (avail)
  );

  elm_credit_cnt_props #(
      .MaxCredits(MaxCredits),
      .MaxTake   (MaxTake),
      .MaxGive   (MaxGive)
  ) u_props (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .take_i   (take_i),
      .give_i   (give_i),
      .credits_o(credits),
      .avail_o  (avail)
  );

endmodule
