// tb_elm_spill_reg: random valid/ready traffic through elm_spill_reg against a queue model.
// The model holds at most two beats: in_ready_o is high while fewer than two are held
// before this cycle's pop is known (the skid entry is free), out_valid_o while any is held;
// beats leave in order. Also checks full throughput: with in_valid_i and out_ready_i high
// for a long run, one beat passes every cycle.
module tb_elm_spill_reg;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned Seed = 32'h5eed_0006;

  typedef logic [15:0] data_t;

  logic  clk = 1'b0;
  logic  rst_n = 1'b0;
  logic  flush;
  logic  in_valid;
  logic  in_ready;
  data_t in_data;
  logic  out_valid;
  logic  out_ready;
  data_t out_data;

  always #5 clk = !clk;

  elm_spill_reg #(
      .T(data_t)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data)
  );

  task automatic fail(input string msg);
    $display("FAIL tb_elm_spill_reg: %s", msg);
    $fatal(1);
  endtask

  data_t       model_q[$];
  data_t       next_data;
  bit          hold;
  int unsigned streak;
  int unsigned max_streak;

  initial begin
    void'($urandom(Seed));
    flush      = 1'b0;
    in_valid   = 1'b0;
    in_data    = '0;
    out_ready  = 1'b0;
    next_data  = '0;
    hold       = 1'b0;
    streak     = 0;
    max_streak = 0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cyc = 0; cyc < Cycles; cyc++) begin
      bit push;
      bit pop;
      bit stream;
      @(negedge clk);
      // Every 1000 cycles, 100 cycles of back-to-back traffic.
      stream = (cyc % 1000) >= 900;
      flush  = !stream && ($urandom_range(99) < 2);
      if (!hold) begin
        in_valid = stream || ($urandom_range(99) < 60);
        in_data  = next_data;
      end
      out_ready = stream || ($urandom_range(99) < 60);
      #1;
      if (in_ready !== (model_q.size() < 2)) begin
        fail($sformatf("in_ready_o %b with %0d beats held", in_ready, model_q.size()));
      end
      if (out_valid !== (model_q.size() > 0)) begin
        fail($sformatf("out_valid_o %b with %0d beats held", out_valid, model_q.size()));
      end
      if (out_valid && out_data !== model_q[0]) begin
        fail($sformatf("out_data_o %h, expected %h", out_data, model_q[0]));
      end
      push = in_valid && in_ready;
      pop  = out_valid && out_ready;
      if (stream && push && pop) begin
        streak++;
        if (streak > max_streak) max_streak = streak;
      end else begin
        streak = 0;
      end
      hold = in_valid && !in_ready && !flush;
      if (push) next_data = next_data + 1'b1;
      if (pop) void'(model_q.pop_front());
      if (push) model_q.push_back(in_data);
      if (flush) model_q.delete();
    end
    if (max_streak < 90) begin
      fail($sformatf("no full throughput: longest back-to-back run %0d cycles", max_streak));
    end
    $display("PASS tb_elm_spill_reg");
    $finish;
  end

  initial begin
    #(10 * (Cycles + 1000));
    fail("watchdog: simulation did not finish");
  end

endmodule
