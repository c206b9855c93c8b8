// tb_elm_ram: elm_ram_1p and elm_ram_1r1w against array models, for several shapes.
// Built twice: default (flop) view, and with ELM_ASAP7_MACROS plus the behavioral macro
// stubs (tb_elm_ram_macro), where shapes above 4096 bits are tiled from macros.
// After writing every address once, random traffic: rdata_o must equal the model word read
// in the previous read cycle and hold it until the next read; elm_ram_1r1w reads of the
// address written in the same cycle must return the old word.
// Shapes (Depth x Width): 16x32, 256x64, 100x70, 512x100, 2048x39, 300x46.
module tb_elm_ram;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned NumCfg = 6;
  localparam int unsigned Seed = 32'h5eed_0007;

  logic clk = 1'b0;
  bit [NumCfg-1:0] done;

  always #5 clk = !clk;

  task automatic fail(input string msg);
    $display("FAIL tb_elm_ram: %s", msg);
    $fatal(1);
  endtask

  function automatic int unsigned cfg_val(input int unsigned c, input int unsigned f);
    int unsigned t[NumCfg][2];
    t = '{'{16, 32}, '{256, 64}, '{100, 70}, '{512, 100}, '{2048, 39}, '{300, 46}};
    return t[c][f];
  endfunction

  for (genvar c = 0; c < NumCfg; c++) begin : gen_cfg
    localparam int unsigned Depth = cfg_val(c, 0);
    localparam int unsigned Width = cfg_val(c, 1);
    localparam int unsigned AddrW = $clog2(Depth);

    typedef logic [Width-1:0] word_t;

    logic             p_req;
    logic             p_we;
    logic [AddrW-1:0] p_addr;
    word_t            p_wdata;
    word_t            p_rdata;
    logic             d_we;
    logic [AddrW-1:0] d_waddr;
    word_t            d_wdata;
    logic             d_re;
    logic [AddrW-1:0] d_raddr;
    word_t            d_rdata;

    elm_ram_1p #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram_1p (
        .clk_i  (clk),
        .req_i  (p_req),
        .we_i   (p_we),
        .addr_i (p_addr),
        .wdata_i(p_wdata),
        .rdata_o(p_rdata)
    );

    elm_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram_1r1w (
        .clk_i  (clk),
        .we_i   (d_we),
        .waddr_i(d_waddr),
        .wdata_i(d_wdata),
        .re_i   (d_re),
        .raddr_i(d_raddr),
        .rdata_o(d_rdata)
    );

    function automatic word_t rand_word();
      word_t w;
      for (int unsigned b = 0; b < Width; b += 32) begin
        w = (w << 32) | word_t'($urandom());
      end
      return w;
    endfunction

    word_t p_model[Depth];
    word_t d_model[Depth];
    word_t p_exp;
    word_t d_exp;
    bit    p_known;
    bit    d_known;
    int unsigned collisions;

    initial begin
      p_req      = 1'b0;
      p_we       = 1'b0;
      p_addr     = '0;
      p_wdata    = '0;
      d_we       = 1'b0;
      d_waddr    = '0;
      d_wdata    = '0;
      d_re       = 1'b0;
      d_raddr    = '0;
      p_known    = 1'b0;
      d_known    = 1'b0;
      collisions = 0;
      #(c + 1);
      // Fill both RAMs
      for (int unsigned a = 0; a < Depth; a++) begin
        @(negedge clk);
        p_req      = 1'b1;
        p_we       = 1'b1;
        p_addr     = AddrW'(a);
        p_wdata    = rand_word();
        p_model[a] = p_wdata;
        d_we       = 1'b1;
        d_waddr    = AddrW'(a);
        d_wdata    = rand_word();
        d_model[a] = d_wdata;
      end
      for (int unsigned cyc = 0; cyc < Cycles; cyc++) begin
        bit p_rd;
        bit d_rd;
        @(negedge clk);
        #1;
        if (p_known && p_rdata !== p_exp) begin
          fail($sformatf(
               "1p %0dx%0d cycle %0d: rdata %h, expected %h", Depth, Width, cyc, p_rdata, p_exp));
        end
        if (d_known && d_rdata !== d_exp) begin
          fail($sformatf(
               "1r1w %0dx%0d cycle %0d: rdata %h, expected %h", Depth, Width, cyc, d_rdata, d_exp));
        end
        // Next cycle's operations; the models are updated as the edge will do.
        p_req   = ($urandom_range(99) < 70);
        p_we    = ($urandom_range(99) < 40);
        p_addr  = AddrW'($urandom_range(Depth - 1));
        p_wdata = rand_word();
        p_rd    = p_req && !p_we;
        if (p_rd) begin
          p_exp   = p_model[p_addr];
          p_known = 1'b1;
        end else if (p_req) begin
          p_model[p_addr] = p_wdata;
        end
        d_we    = ($urandom_range(99) < 50);
        d_waddr = AddrW'($urandom_range(Depth - 1));
        d_wdata = rand_word();
        d_re    = ($urandom_range(99) < 50);
        d_raddr = ($urandom_range(99) < 20) ? d_waddr : AddrW'($urandom_range(Depth - 1));
        if (d_re) begin
          d_exp   = d_model[d_raddr];  // old data on a same-address write
          d_known = 1'b1;
          if (d_we && d_waddr == d_raddr) collisions++;
        end
        if (d_we) begin
          d_model[d_waddr] = d_wdata;
        end
      end
      if (collisions < 100) fail("too few read-during-write collisions");
      done[c] = 1'b1;
    end
  end

  initial begin
    void'($urandom(Seed));
    done = '0;
    wait (&done);
    $display("PASS tb_elm_ram");
    $finish;
  end

  initial begin
    #(10 * (Cycles + 4096));
    fail("watchdog: simulation did not finish");
  end

endmodule
