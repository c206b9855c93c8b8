// tb_elm_iq_age_matrix: random test of the issue-queue age matrix (rtl/issue) with the
// checker of dv/formal bound to it, for 8 entries with 2 allocation slots and 2 request
// vectors, and 24 entries with 4 slots. Each cycle the test frees random occupied entries,
// allocates random free entries (one per slot, some slots idle) and raises random requests
// from occupied entries. The checker keeps the allocation order from the ports and checks
// both picks every cycle; the test itself checks that each pick is one-hot, that a pick is
// given whenever there is a request (two picks for two or more), and that the picks differ.
module tb_elm_iq_age_matrix;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned NumCfg = 2;
  localparam int unsigned Seed = 32'h5eed_0008;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  bit   running = 1'b0;
  int   done_cfgs = 0;

  always #5 clk = !clk;

  task automatic fail(input string msg);
    $display("FAIL tb_elm_iq_age_matrix: %s", msg);
    $fatal(1);
  endtask

  function automatic int unsigned cfg_n(input int unsigned c);
    return (c == 0) ? 8 : 24;
  endfunction

  function automatic int unsigned cfg_slots(input int unsigned c);
    return (c == 0) ? 2 : 4;
  endfunction

  for (genvar c = 0; c < NumCfg; c++) begin : gen_cfg
    localparam int unsigned N = cfg_n(c);
    localparam int unsigned Slots = cfg_slots(c);
    localparam int unsigned NumReq = 2;

    logic [Slots-1:0][N-1:0]  alloc;
    logic [N-1:0]             occupied;
    logic [NumReq-1:0][N-1:0] req;
    logic [NumReq-1:0][N-1:0] oldest;
    logic [NumReq-1:0][N-1:0] second;

    elm_iq_age_matrix #(
        .N     (N),
        .Slots (Slots),
        .NumReq(NumReq)
    ) u_dut (
        .clk_i     (clk),
        .rst_ni    (rst_n),
        .alloc_i   (alloc),
        .occupied_i(occupied),
        .req_i     (req),
        .oldest_o  (oldest),
        .second_o  (second)
    );

    function automatic int unsigned ones(input logic [N-1:0] v);
      int unsigned n = 0;
      for (int unsigned i = 0; i < N; i++) n += v[i];
      return n;
    endfunction

    initial begin
      logic [N-1:0] taken;
      logic [N-1:0] joined;
      alloc    = '0;
      occupied = '0;
      req      = '0;
      joined   = '0;
      wait (running);
      for (int unsigned it = 0; it < Cycles; it++) begin
        @(negedge clk);
        // Occupancy of this cycle: last cycle's allocations join, random entries leave.
        occupied = (occupied & N'({$urandom(), $urandom()} | {$urandom(), $urandom()})) | joined;
        // Allocation of this cycle: random free entries, one per slot
        alloc = '0;
        taken = occupied;
        for (int unsigned s = 0; s < Slots; s++) begin
          if ($urandom_range(99) < 60 && taken != '1) begin
            int unsigned e;
            e = $urandom_range(N - 1);
            while (taken[e]) e = (e + 1) % N;
            alloc[s][e] = 1'b1;
            taken[e]    = 1'b1;
          end
        end
        joined = taken & ~occupied;
        for (int unsigned r = 0; r < NumReq; r++) begin
          req[r] = occupied & N'({$urandom(), $urandom()});
        end
        #1;
        for (int unsigned r = 0; r < NumReq; r++) begin
          if (ones(oldest[r]) != ((req[r] != '0) ? 1 : 0)) begin
            fail($sformatf("N %0d: oldest pick %b for requests %b", N, oldest[r], req[r]));
          end
          if (ones(second[r]) != ((ones(req[r]) >= 2) ? 1 : 0)) begin
            fail($sformatf("N %0d: second pick %b for requests %b", N, second[r], req[r]));
          end
          if ((oldest[r] & second[r]) != '0) begin
            fail($sformatf("N %0d: both picks %b", N, oldest[r]));
          end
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
    $display("tb_elm_iq_age_matrix: %0d configurations, %0d cycles each", NumCfg, Cycles);
    $display("PASS tb_elm_iq_age_matrix");
    $finish;
  end

endmodule
