// tb_elm_rr_arb: random test of elm_rr_arb for N = 1, 3, 4, 5, 8.
// Reference: a round-robin model that searches from its priority pointer upward (with wrap)
// and moves the pointer past the granted requester when the grant is consumed.
// Checks every cycle: gnt_o equals the model grant, is one-hot or zero, gnt_idx_o and valid_o
// match; fairness: a request held until granted waits fewer than N consumed grants.
module tb_elm_rr_arb;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned NumCfg = 5;
  localparam int unsigned Seed = 32'h5eed_0002;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  bit   running = 1'b0;

  always #5 clk = !clk;

  task automatic fail(input string msg);
    $display("FAIL tb_elm_rr_arb: %s", msg);
    $fatal(1);
  endtask

  function automatic int unsigned cfg_n(input int unsigned c);
    case (c)
      0: return 1;
      1: return 3;
      2: return 4;
      3: return 5;
      default: return 8;
    endcase
  endfunction

  for (genvar c = 0; c < NumCfg; c++) begin : gen_cfg
    localparam int unsigned N = cfg_n(c);
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1;

    logic [N-1:0]    req;
    logic            advance;
    logic [N-1:0]    gnt;
    logic [IdxW-1:0] gnt_idx;
    logic            valid;

    elm_rr_arb #(
        .N(N)
    ) u_dut (
        .clk_i    (clk),
        .rst_ni   (rst_n),
        .req_i    (req),
        .advance_i(advance),
        .gnt_o    (gnt),
        .gnt_idx_o(gnt_idx),
        .valid_o  (valid)
    );

    int unsigned ptr;
    int unsigned wait_cnt[N];
    int unsigned max_wait;
    int unsigned grants;
    logic [N-1:0] served;

    initial begin
      req      = '0;
      advance  = 1'b0;
      ptr      = 0;
      max_wait = 0;
      grants   = 0;
      served   = '0;
      for (int unsigned i = 0; i < N; i++) begin
        wait_cnt[i] = 0;
      end
      wait (running);
      forever begin
        int          exp_idx;
        logic [N-1:0] exp_gnt;
        @(negedge clk);
        // The request granted and consumed at the last edge is served.
        req    = req & ~served;
        served = '0;
        // A pending request stays until it is granted and consumed (rarely withdrawn).
        for (int unsigned i = 0; i < N; i++) begin
          if (!req[i]) begin
            req[i] = ($urandom_range(99) < 40);
          end else if ($urandom_range(99) < 2) begin
            req[i]      = 1'b0;
            wait_cnt[i] = 0;
          end
        end
        advance = ($urandom_range(99) < 75);
        #1;
        exp_idx = -1;
        for (int unsigned k = 0; k < N; k++) begin
          int unsigned i;
          i = (ptr + k) % N;
          if (exp_idx < 0 && req[i]) begin
            exp_idx = int'(i);
          end
        end
        exp_gnt = '0;
        if (exp_idx >= 0) begin
          exp_gnt[exp_idx] = 1'b1;
        end
        if (!$onehot0(gnt)) begin
          fail($sformatf("N=%0d: grant %b not one-hot", N, gnt));
        end
        if (gnt !== exp_gnt) begin
          fail($sformatf("N=%0d: grant %b, expected %b (req %b, ptr %0d)", N, gnt, exp_gnt, req, ptr
               ));
        end
        if (valid !== (exp_idx >= 0)) begin
          fail($sformatf("N=%0d: valid_o %b, expected %b", N, valid, exp_idx >= 0));
        end
        if (exp_idx >= 0 && gnt_idx !== IdxW'(exp_idx)) begin
          fail($sformatf("N=%0d: gnt_idx_o %0d, expected %0d", N, gnt_idx, exp_idx));
        end
        // Consume the grant: pointer past the winner, waiting counts of the others grow.
        if (advance && exp_idx >= 0) begin
          grants++;
          for (int unsigned i = 0; i < N; i++) begin
            if (int'(i) == exp_idx) begin
              wait_cnt[i] = 0;
            end else if (req[i]) begin
              wait_cnt[i]++;
              if (wait_cnt[i] > max_wait) begin
                max_wait = wait_cnt[i];
              end
              if (wait_cnt[i] >= N) begin
                fail($sformatf("N=%0d: requester %0d waited %0d grants", N, i, wait_cnt[i]));
              end
            end
          end
          ptr = (exp_idx + 1) % N;
          served[exp_idx] = 1'b1;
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
    if (gen_cfg[4].max_wait < 4 || gen_cfg[4].grants < Cycles / 4) begin
      fail($sformatf(
           "N=8: weak stimulus (max wait %0d, grants %0d)", gen_cfg[4].max_wait, gen_cfg[4].grants
           ));
    end
    $display("PASS tb_elm_rr_arb");
    $finish;
  end

  initial begin
    #(10 * (Cycles + 1000));
    fail("watchdog: simulation did not finish");
  end

endmodule
