// tb_elm_fifo: random push/pop/flush test of elm_fifo against a queue model.
// Configurations: Depth 1, 3, 4, 8 (and 5), each with FallThrough 0 and 1. The producer
// follows the valid/ready rules (valid and data held until accepted, unless flushed).
// Every cycle the model gives the expected in_ready_o, out_valid_o, out_data_o and count_o.
module tb_elm_fifo;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned NumCfg = 10;
  localparam int unsigned Seed = 32'h5eed_0001;

  typedef logic [15:0] data_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  bit   running = 1'b0;

  always #5 clk = !clk;

  task automatic fail(input string msg);
    $display("FAIL tb_elm_fifo: %s", msg);
    $fatal(1);
  endtask

  function automatic int unsigned cfg_depth(input int unsigned c);
    case (c / 2)
      0: return 1;
      1: return 3;
      2: return 4;
      3: return 8;
      default: return 5;
    endcase
  endfunction

  for (genvar c = 0; c < NumCfg; c++) begin : gen_cfg
    localparam int unsigned Depth = cfg_depth(c);
    localparam bit FallThrough = c[0];
    localparam int unsigned CntW = $clog2(Depth + 1);

    logic            flush;
    logic            in_valid;
    logic            in_ready;
    data_t           in_data;
    logic            out_valid;
    logic            out_ready;
    data_t           out_data;
    logic [CntW-1:0] count;

    elm_fifo #(
        .T          (data_t),
        .Depth      (Depth),
        .FallThrough(FallThrough)
    ) u_dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .flush_i    (flush),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o (out_data),
        .count_o    (count)
    );

    data_t       model_q[$];
    data_t       next_data;
    int unsigned pops;
    int unsigned full_seen;
    bit          hold;
    int unsigned in_rate;
    int unsigned out_rate;

    initial begin
      flush     = 1'b0;
      in_valid  = 1'b0;
      in_data   = '0;
      out_ready = 1'b0;
      next_data = data_t'(c * 4096);
      pops      = 0;
      full_seen = 0;
      hold      = 1'b0;
      in_rate   = 50;
      out_rate  = 50;
      wait (running);
      forever begin
        logic  exp_ready;
        logic  exp_valid;
        data_t exp_data;
        bit    push;
        bit    pop;
        @(negedge clk);
        // Change the traffic mix now and then (fill up, drain, balanced).
        if ($urandom_range(199) == 0) begin
          in_rate  = $urandom_range(10, 95);
          out_rate = $urandom_range(10, 95);
        end
        flush = ($urandom_range(99) < 2);
        if (!hold) begin
          in_valid = ($urandom_range(99) < in_rate);
          in_data  = next_data;
        end
        out_ready = ($urandom_range(99) < out_rate);
        #1;
        exp_ready = (model_q.size() < Depth);
        exp_valid = (model_q.size() > 0) || (FallThrough && in_valid);
        exp_data  = (model_q.size() > 0) ? model_q[0] : in_data;
        if (in_ready !== exp_ready) begin
          fail($sformatf("cfg %0d: in_ready_o %b, expected %b", c, in_ready, exp_ready));
        end
        if (out_valid !== exp_valid) begin
          fail($sformatf("cfg %0d: out_valid_o %b, expected %b", c, out_valid, exp_valid));
        end
        if (exp_valid && out_data !== exp_data) begin
          fail($sformatf("cfg %0d: out_data_o %h, expected %h", c, out_data, exp_data));
        end
        if (count !== CntW'(model_q.size())) begin
          fail($sformatf("cfg %0d: count_o %0d, expected %0d", c, count, model_q.size()));
        end
        push = in_valid && exp_ready;
        pop  = exp_valid && out_ready;
        if (model_q.size() == Depth) begin
          full_seen++;
        end
        if (pop) begin
          pops++;
        end
        if (push) begin
          next_data = next_data + 1'b1;
        end
        hold = in_valid && !exp_ready && !flush;
        // Model update for the coming edge
        if (pop && model_q.size() > 0) begin
          void'(model_q.pop_front());
        end else if (pop) begin
          push = 1'b0;  // fall-through: delivered, never stored
        end
        if (push) begin
          model_q.push_back(in_data);
        end
        if (flush) begin
          model_q.delete();
        end
      end
    end
  end

  initial begin
    void'($urandom(Seed));
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n   = 1'b1;
    running = 1'b1;
    repeat (Cycles) @(posedge clk);
    for (int unsigned k = 0; k < NumCfg; k++) begin
      // Progress: every configuration moved data and was full at some point.
      int unsigned p;
      int unsigned f;
      case (k)
        0: begin
          p = gen_cfg[0].pops;
          f = gen_cfg[0].full_seen;
        end
        1: begin
          p = gen_cfg[1].pops;
          f = gen_cfg[1].full_seen;
        end
        2: begin
          p = gen_cfg[2].pops;
          f = gen_cfg[2].full_seen;
        end
        3: begin
          p = gen_cfg[3].pops;
          f = gen_cfg[3].full_seen;
        end
        4: begin
          p = gen_cfg[4].pops;
          f = gen_cfg[4].full_seen;
        end
        5: begin
          p = gen_cfg[5].pops;
          f = gen_cfg[5].full_seen;
        end
        6: begin
          p = gen_cfg[6].pops;
          f = gen_cfg[6].full_seen;
        end
        7: begin
          p = gen_cfg[7].pops;
          f = gen_cfg[7].full_seen;
        end
        8: begin
          p = gen_cfg[8].pops;
          f = gen_cfg[8].full_seen;
        end
        default: begin
          p = gen_cfg[9].pops;
          f = gen_cfg[9].full_seen;
        end
      endcase
      if (p < Cycles / 10 || f == 0) begin
        fail($sformatf("cfg %0d: too little traffic (pops %0d, full cycles %0d)", k, p, f));
      end
    end
    $display("PASS tb_elm_fifo");
    $finish;
  end

  // Watchdog
  initial begin
    #(10 * (Cycles + 1000));
    fail("watchdog: simulation did not finish");
  end

endmodule
