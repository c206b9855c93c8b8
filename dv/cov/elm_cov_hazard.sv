// elm_cov_hazard: functional coverage of register hazard pairs in elm_core (testbench only).
// A pair is a consumer issue packet and the producer of one of its integer sources. The
// producer class (ALU, multiply, divide, load) of each physical register is taken from the
// issue packet that writes it; its wakeup cycle from the issue unit's wakeup vector (an ALU
// uop in its select cycle, a multiply two cycles after select, a divide at its write-slot
// grant, a load in M0). Issue packets are registered (I1), one cycle after select, and a
// consumer can be selected one cycle after the wakeup at the earliest, so the distance of a
// pair is (consumer packet cycle) - (producer wakeup cycle) - 2: 0 is back-to-back issue.
// Pairs at distances 0 to 3 are sampled, with the consumer class (ALU, branch and CSR uops
// count as ALU; multiply; divide; load; store address or data); a divide producer's pairs are
// their own coverpoint, without divide to divide at 0 and 1: the divider takes one divide at
// a time and is idle three cycles after the write-slot grant, so the dependent divide's
// packet comes at distance 2 at the earliest (elm_div, elm_issue). A source's operand is
// consumed by rs1 and rs2 of an integer packet, rs1 of an address packet and rs2 of a
// store-data packet. Cancelled issues (load shadow) are sampled as issued. A pair closer than
// back-to-back (or a divide closer than 2 after its divide) would mean the timing above is
// wrong: they are counted and printed at the end.
// Bound into elm_core by elm_cov_bind; reads the core's own signals only.
module elm_cov_hazard #(
    parameter elm_pkg::elm_cfg_t Cfg = elm_pkg::ElmCfgApplication,
    localparam int unsigned NumAlu = Cfg.NumAlu,
    localparam int unsigned NumAp = Cfg.NumAddrPipes,
    localparam int unsigned NumWb = NumAlu + NumAp
) (
    // clock and core-domain reset
    input logic                                     clk_i,
    input logic                                     rst_ni,
    // wakeups of the cycle (issue unit, all classes)
    input elm_pkg::elm_wakeup_t [ NumWb-1:0]        wakeup_i,
    // issue packets (I1): integer ports, address pipes, store data
    input logic                 [NumAlu-1:0]        iss_int_valid_i,
    input elm_pkg::elm_uop_t    [NumAlu-1:0]        iss_int_uop_i,
    input logic                 [ NumAp-1:0]        iss_mem_valid_i,
    input elm_pkg::elm_uop_t    [ NumAp-1:0]        iss_mem_uop_i,
    input logic                                     iss_std_valid_i,
    // only the source fields of the store-data packet are read
    /* verilator lint_off UNUSEDSIGNAL */
    input elm_pkg::elm_uop_t                        iss_std_uop_i
    /* verilator lint_on UNUSEDSIGNAL */
);
  import elm_pkg::*;

  localparam int unsigned NumPregs = MaxPhysRegs;
  localparam int MaxDist = 3;
  localparam int PacketDelay = 2;  // wakeup to the consumer's registered issue packet
  localparam int DivDivMin = 2;  // earliest distance of a divide after the divide it reads

  typedef enum logic [1:0] {
    ProdAlu  = 2'd0,
    ProdMul  = 2'd1,
    ProdDiv  = 2'd2,
    ProdLoad = 2'd3
  } prod_e;

  typedef enum logic [2:0] {
    ConsAlu   = 3'd0,
    ConsMul   = 3'd1,
    ConsDiv   = 3'd2,
    ConsLoad  = 3'd3,
    ConsStore = 3'd4
  } cons_e;

  // The 5.052 linter sees the sample arguments and unused members (option, __Vint)
  // inside the generated covergroup class: not signals of this module.
  /* verilator lint_off VARHIDDEN */
  /* verilator lint_off UNUSEDSIGNAL */
  covergroup cg_hazard with function sample (prod_e s_prod, cons_e s_cons, int s_dist);
    cp_producer: coverpoint s_prod {
      bins alu = {ProdAlu}; bins mul = {ProdMul}; bins div = {ProdDiv}; bins load = {ProdLoad};
    }
    cp_consumer: coverpoint s_cons {
      bins alu = {ConsAlu};
      bins mul = {ConsMul};
      bins div = {ConsDiv};
      bins load = {ConsLoad};
      bins store = {ConsStore};
    }
    cp_distance: coverpoint s_dist {bins d[] = {[0 : MaxDist]};}
    x_producer_distance: cross cp_producer, cp_distance;
    // producer x consumer x distance: ALU, multiply and load producers here, divide below
    cp_producer_nodiv: coverpoint s_prod {
      bins alu = {ProdAlu}; bins mul = {ProdMul}; bins load = {ProdLoad};
    }
    x_producer_consumer_distance: cross cp_producer_nodiv, cp_consumer, cp_distance;
    cp_div_consumer_distance: coverpoint (int'(s_cons) * (MaxDist + 1) + s_dist)
        iff (s_prod == ProdDiv) {
      bins alu_d0 = {0};
      bins alu_d1 = {1};
      bins alu_d2 = {2};
      bins alu_d3 = {3};
      bins mul_d0 = {4};
      bins mul_d1 = {5};
      bins mul_d2 = {6};
      bins mul_d3 = {7};
      bins div_d2 = {10};
      bins div_d3 = {11};
      bins load_d0 = {12};
      bins load_d1 = {13};
      bins load_d2 = {14};
      bins load_d3 = {15};
      bins store_d0 = {16};
      bins store_d1 = {17};
      bins store_d2 = {18};
      bins store_d3 = {19};
    }
  endgroup
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on VARHIDDEN */

  cg_hazard cg = new();

  longint cycle;
  longint n_early;  // pairs closer than back-to-back: a wrong timing model if not zero
  longint wake_cycle[NumPregs];
  bit wake_seen[NumPregs];
  prod_e prod_class[NumPregs];
  bit class_seen[NumPregs];

  initial begin
    cycle = 0;
    n_early = 0;
    for (int i = 0; i < NumPregs; i++) begin
      wake_seen[i] = 1'b0;
      class_seen[i] = 1'b0;
      wake_cycle[i] = 0;
      prod_class[i] = ProdAlu;
    end
  end

  // The class functions read the fu field of a whole uop.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cons_e int_class(elm_uop_t uop);
    if (uop.fu == FuMul) return ConsMul;
    if (uop.fu == FuDiv) return ConsDiv;
    return ConsAlu;
  endfunction

  function automatic prod_e prod_of(elm_uop_t uop);
    if (uop.fu == FuMul) return ProdMul;
    if (uop.fu == FuDiv) return ProdDiv;
    if ((uop.fu == FuLd) || (uop.fu == FuAmo)) return ProdLoad;
    return ProdAlu;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // One pair: the source preg of a consumer of class cons issued in this cycle.
  task automatic pair(elm_rtype_e src_type, elm_preg_t preg, cons_e cons);
    longint gap;
    if ((src_type != RtInt) || (preg == '0) || !wake_seen[preg] || !class_seen[preg]) return;
    gap = cycle - wake_cycle[preg] - longint'(PacketDelay);
    if ((prod_class[preg] == ProdDiv) && (cons == ConsDiv) && (gap < longint'(DivDivMin))) begin
      n_early++;
    end else if ((gap >= 0) && (gap <= longint'(MaxDist))) begin
      cg.sample(prod_class[preg], cons, int'(gap));
    end else if (gap < 0) begin
      n_early++;
    end
  endtask

  // A producer of a register: its class, for the consumers that follow.
  task automatic produce(elm_uop_t uop);
    if ((uop.rd_type == RtInt) && (uop.pdst != '0)) begin
      prod_class[uop.pdst] = prod_of(uop);
      class_seen[uop.pdst] = 1'b1;
    end
  endtask

  always @(posedge clk_i) begin
    if (rst_ni) begin
      cycle <= cycle + 1;
      // consumers of this cycle, against producers of earlier cycles
      for (int unsigned i = 0; i < NumAlu; i++) begin
        if (iss_int_valid_i[i]) begin
          pair(iss_int_uop_i[i].rs1_type, iss_int_uop_i[i].prs1, int_class(iss_int_uop_i[i]));
          pair(iss_int_uop_i[i].rs2_type, iss_int_uop_i[i].prs2, int_class(iss_int_uop_i[i]));
        end
      end
      for (int unsigned p = 0; p < NumAp; p++) begin
        if (iss_mem_valid_i[p]) begin
          pair(iss_mem_uop_i[p].rs1_type, iss_mem_uop_i[p].prs1,
               (iss_mem_uop_i[p].fu == FuLd) ? ConsLoad : ConsStore);
        end
      end
      if (iss_std_valid_i) begin
        pair(iss_std_uop_i.rs2_type, iss_std_uop_i.prs2, ConsStore);
      end
      // producers of this cycle
      for (int unsigned i = 0; i < NumAlu; i++) begin
        if (iss_int_valid_i[i]) produce(iss_int_uop_i[i]);
      end
      for (int unsigned p = 0; p < NumAp; p++) begin
        if (iss_mem_valid_i[p] && (iss_mem_uop_i[p].fu != FuSt)) produce(iss_mem_uop_i[p]);
      end
      for (int unsigned w = 0; w < NumWb; w++) begin
        if (wakeup_i[w].valid && !wakeup_i[w].fp) begin
          wake_cycle[wakeup_i[w].pdst] <= cycle;
          wake_seen[wakeup_i[w].pdst] <= 1'b1;
        end
      end
    end
  end

  final begin
    if (n_early != 0) begin
      $display("WARNING elm_cov_hazard: %0d pairs closer than back-to-back issue", n_early);
    end
  end
endmodule
