// tb_elm_age_arb: random test of elm_age_arb against a brute-force oldest search.
// Ages are drawn as ROB positions: a random head plus an offset below 2**(AgeW-1), taken
// modulo 2**AgeW, so the wrap bit flips inside the window. The reference compares the
// offsets (smaller is older) and keeps the lowest index on a tie; it never uses the
// wrap-bit rule, so it also checks the compare of the design.
// Configurations (N, AgeW): (1,4) (2,4) (3,5) (4,8) (5,6) (8,4) (16,8).
module tb_elm_age_arb;
  localparam int unsigned Iters = 20000;
  localparam int unsigned NumCfg = 7;
  localparam int unsigned Seed = 32'h5eed_0005;

  task automatic fail(input string msg);
    $display("FAIL tb_elm_age_arb: %s", msg);
    $fatal(1);
  endtask

  function automatic int unsigned cfg_val(input int unsigned c, input int unsigned f);
    int unsigned t[NumCfg][2];
    t = '{'{1, 4}, '{2, 4}, '{3, 5}, '{4, 8}, '{5, 6}, '{8, 4}, '{16, 8}};
    return t[c][f];
  endfunction

  bit [NumCfg-1:0] done;

  for (genvar c = 0; c < NumCfg; c++) begin : gen_cfg
    localparam int unsigned N = cfg_val(c, 0);
    localparam int unsigned AgeW = cfg_val(c, 1);
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1;
    localparam int unsigned Window = 1 << (AgeW - 1);

    logic [N-1:0]           req;
    logic [N-1:0][AgeW-1:0] age;
    logic [N-1:0]           gnt;
    logic [IdxW-1:0]        gnt_idx;
    logic                   valid;

    elm_age_arb #(
        .N   (N),
        .AgeW(AgeW)
    ) u_dut (
        .req_i    (req),
        .age_i    (age),
        .gnt_o    (gnt),
        .gnt_idx_o(gnt_idx),
        .valid_o  (valid)
    );

    initial begin
      int unsigned offset[N];
      int unsigned head;
      int          best;
      logic [N-1:0] exp_gnt;
      req = '0;
      age = '0;
      #(c + 1);
      for (int unsigned it = 0; it < Iters; it++) begin
        head = $urandom_range((1 << AgeW) - 1);
        for (int unsigned i = 0; i < N; i++) begin
          offset[i] = $urandom_range(Window - 1);
          age[i]    = AgeW'(head + offset[i]);
          req[i]    = ($urandom_range(99) < ((it % 3 == 0) ? 15 : 60));
        end
        #10;
        best = -1;
        for (int unsigned i = 0; i < N; i++) begin
          if (req[i] && (best < 0 || offset[i] < offset[best])) begin
            best = int'(i);
          end
        end
        exp_gnt = '0;
        if (best >= 0) exp_gnt[best] = 1'b1;
        if (valid !== (best >= 0)) begin
          fail($sformatf("N=%0d AgeW=%0d: valid_o %b, req %b", N, AgeW, valid, req));
        end
        if (gnt !== exp_gnt) begin
          fail($sformatf(
               "N=%0d AgeW=%0d: grant %b, expected %b (req %b, head %0d)",
               N,
               AgeW,
               gnt,
               exp_gnt,
               req,
               head
               ));
        end
        if (best >= 0 && gnt_idx !== IdxW'(best)) begin
          fail($sformatf("N=%0d AgeW=%0d: gnt_idx_o %0d, expected %0d", N, AgeW, gnt_idx, best));
        end
      end
      done[c] = 1'b1;
    end
  end

  initial begin
    void'($urandom(Seed));
    done = '0;
    wait (&done);
    $display("PASS tb_elm_age_arb");
    $finish;
  end

  initial begin
    #(10 * (Iters + 1000));
    fail("watchdog: simulation did not finish");
  end

endmodule
