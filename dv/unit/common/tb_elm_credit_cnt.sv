// tb_elm_credit_cnt: random legal take/give traffic on elm_credit_cnt against a counter model.
// Configurations (MaxCredits, MaxTake, MaxGive): (4,1,1), (6,3,2), (1,1,1), (9,4,4).
// The sender takes at most the credits shown; the receiver returns at most what is
// outstanding. Checks credits_o and avail_o every cycle, the reset value, and that the
// counter reached both zero and MaxCredits after reset.
module tb_elm_credit_cnt;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned NumCfg = 4;
  localparam int unsigned Seed = 32'h5eed_0003;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  bit   running = 1'b0;

  always #5 clk = !clk;

  task automatic fail(input string msg);
    $display("FAIL tb_elm_credit_cnt: %s", msg);
    $fatal(1);
  endtask

  function automatic int unsigned cfg_max(input int unsigned c, input int unsigned f);
    int unsigned t[NumCfg][3];
    t = '{'{4, 1, 1}, '{6, 3, 2}, '{1, 1, 1}, '{9, 4, 4}};
    return t[c][f];
  endfunction

  function automatic int unsigned min2(input int unsigned a, input int unsigned b);
    return (a < b) ? a : b;
  endfunction

  for (genvar c = 0; c < NumCfg; c++) begin : gen_cfg
    localparam int unsigned MaxCredits = cfg_max(c, 0);
    localparam int unsigned MaxTake = cfg_max(c, 1);
    localparam int unsigned MaxGive = cfg_max(c, 2);
    localparam int unsigned TakeW = $clog2(MaxTake + 1);
    localparam int unsigned GiveW = $clog2(MaxGive + 1);
    localparam int unsigned CntW = $clog2(MaxCredits + 1);

    logic [TakeW-1:0] take;
    logic [GiveW-1:0] give;
    logic [ CntW-1:0] credits;
    logic             avail;

    elm_credit_cnt #(
        .MaxCredits(MaxCredits),
        .MaxTake   (MaxTake),
        .MaxGive   (MaxGive)
    ) u_dut (
        .clk_i    (clk),
        .rst_ni   (rst_n),
        .take_i   (take),
        .give_i   (give),
        .credits_o(credits),
        .avail_o  (avail)
    );

    int unsigned model;
    bit          seen_zero;
    bit          seen_full;

    initial begin
      take      = '0;
      give      = '0;
      model     = MaxCredits;
      seen_zero = 1'b0;
      seen_full = 1'b0;
      wait (running);
      forever begin
        int unsigned t;
        int unsigned g;
        int unsigned bias;
        @(negedge clk);
        #1;
        if (credits !== CntW'(model)) begin
          fail($sformatf("cfg %0d: credits_o %0d, expected %0d", c, credits, model));
        end
        if (avail !== (model != 0)) begin
          fail($sformatf("cfg %0d: avail_o %b with %0d credits", c, avail, model));
        end
        if (model == 0) seen_zero = 1'b1;
        if (model == MaxCredits) seen_full = 1'b1;
        // Alternate phases that drain and refill the credits.
        bias = (($time / 2000) % 2 == 0) ? 70 : 30;
        t = ($urandom_range(99) < bias) ? $urandom_range(min2(MaxTake, model)) : 0;
        g = ($urandom_range(99) < 100 - bias) ?
            $urandom_range(min2(MaxGive, MaxCredits - model)) : 0;
        take  = TakeW'(t);
        give  = GiveW'(g);
        model = model - t + g;
      end
    end
  end

  initial begin
    void'($urandom(Seed));
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    if (gen_cfg[0].credits !== 3'd4 || gen_cfg[1].credits !== 3'd6) begin
      fail("credits after reset differ from MaxCredits");
    end
    running = 1'b1;
    repeat (Cycles) @(posedge clk);
    if (!gen_cfg[0].seen_zero || !gen_cfg[0].seen_full || !gen_cfg[1].seen_zero ||
        !gen_cfg[1].seen_full || !gen_cfg[3].seen_zero || !gen_cfg[3].seen_full) begin
      fail("stimulus did not reach both zero and MaxCredits");
    end
    $display("PASS tb_elm_credit_cnt");
    $finish;
  end

  initial begin
    #(10 * (Cycles + 1000));
    fail("watchdog: simulation did not finish");
  end

endmodule
