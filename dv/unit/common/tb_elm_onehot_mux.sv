// tb_elm_onehot_mux: random test of elm_onehot_mux for N = 1, 3 and 8 with 12-bit inputs.
// Each cycle the select is zero or a random one-hot vector and the inputs are random; the
// expected output is the input at the select's index (zero for an empty select), taken from
// the index the test chose, not from the design.
module tb_elm_onehot_mux;
  localparam int unsigned Cycles = 5000;
  localparam int unsigned NumCfg = 3;
  localparam int unsigned Seed = 32'h5eed_0007;

  typedef logic [11:0] data_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  bit   running = 1'b0;
  int   done_cfgs = 0;

  always #5 clk = !clk;

  task automatic fail(input string msg);
    $display("FAIL tb_elm_onehot_mux: %s", msg);
    $fatal(1);
  endtask

  function automatic int unsigned cfg_n(input int unsigned c);
    case (c)
      0: return 1;
      1: return 3;
      default: return 8;
    endcase
  endfunction

  for (genvar c = 0; c < NumCfg; c++) begin : gen_cfg
    localparam int unsigned N = cfg_n(c);

    logic  [N-1:0] sel;
    data_t [N-1:0] in;
    data_t         out;

    elm_onehot_mux #(
        .N(N),
        .T(data_t)
    ) u_dut (
        .clk_i (clk),
        .rst_ni(rst_n),
        .sel_i (sel),
        .in_i  (in),
        .out_o (out)
    );

    initial begin
      int unsigned pick;
      data_t       expected;
      sel = '0;
      in  = '0;
      wait (running);
      for (int unsigned it = 0; it < Cycles; it++) begin
        @(negedge clk);
        for (int unsigned i = 0; i < N; i++) begin
          in[i] = data_t'($urandom());
        end
        // Index N stands for an empty select.
        pick     = $urandom_range(N);
        sel      = '0;
        expected = '0;
        if (pick < N) begin
          sel[pick] = 1'b1;
          expected  = in[pick];
        end
        #1;
        if (out !== expected) begin
          fail($sformatf("N %0d: select %b, output %h, expected %h", N, sel, out, expected));
        end
      end
      done_cfgs++;
    end
  end

  initial begin
    void'($urandom(Seed));
    repeat (3) @(posedge clk);
    rst_n   = 1'b1;
    running = 1'b1;
    wait (done_cfgs == NumCfg);
    $display("tb_elm_onehot_mux: %0d configurations, %0d cycles each", NumCfg, Cycles);
    $display("PASS tb_elm_onehot_mux");
    $finish;
  end

endmodule
