// elm_cov_fp_hazard: functional coverage of FP register hazard pairs in elm_core (testbench
// only). A pair is an issue packet that reads an FP source and the issue packet that writes
// that FP physical register. Producer classes: FMA pipe (FuFma), FP misc pipe (FuFmisc: add,
// convert, compare, moves), divide/square-root unit (FuFdiv), FP load (address pipe, FP
// destination). Consumer classes: the same three FP pipes (rs1, rs2, rs3 with FP type) and the
// store-data packet of an FP store (rs2). The distance is the consumer packet's cycle minus
// the producer packet's cycle (issue packets are registered, I1): bins 1 to 8 and far
// (9 or more). The cross producer x consumer x distance shows which pipe-to-pipe forwarding
// distances the suite reaches. Cancelled issues (load shadow) are sampled as issued.
// Bound into elm_core by elm_cov_bind; reads the core's own issue packets only.
module elm_cov_fp_hazard #(
    parameter elm_pkg::elm_cfg_t Cfg = elm_pkg::ElmCfgApplication,
    localparam int unsigned NumAp = Cfg.NumAddrPipes,
    localparam int unsigned NumFp = 2
) (
    // clock and core-domain reset
    input logic                                 clk_i,
    input logic                                 rst_ni,
    // issue packets (I1): FP ports, address pipes, store data
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                 [NumFp-1:0]     iss_fp_valid_i,
    input elm_pkg::elm_uop_t    [NumFp-1:0]     iss_fp_uop_i,
    input logic                 [NumAp-1:0]     iss_mem_valid_i,
    input elm_pkg::elm_uop_t    [NumAp-1:0]     iss_mem_uop_i,
    input logic                                 iss_std_valid_i,
    input elm_pkg::elm_uop_t                    iss_std_uop_i
    /* verilator lint_on UNUSEDSIGNAL */
);
  import elm_pkg::*;

  localparam int unsigned NumPregs = MaxPhysRegs;
  localparam int MaxDist = 8;
  localparam int FarDist = MaxDist + 1;

  typedef enum logic [1:0] {
    PrFma  = 2'd0,
    PrMisc = 2'd1,
    PrDiv  = 2'd2,
    PrLoad = 2'd3
  } prod_e;

  typedef enum logic [1:0] {
    CoFma   = 2'd0,
    CoMisc  = 2'd1,
    CoDiv   = 2'd2,
    CoStore = 2'd3
  } cons_e;

  /* verilator lint_off VARHIDDEN */
  /* verilator lint_off UNUSEDSIGNAL */
  covergroup cg_fp_hazard with function sample (prod_e s_prod, cons_e s_cons, int s_dist);
    cp_producer: coverpoint s_prod {
      bins fma = {PrFma}; bins misc = {PrMisc}; bins div = {PrDiv}; bins load = {PrLoad};
    }
    cp_consumer: coverpoint s_cons {
      bins fma = {CoFma}; bins misc = {CoMisc}; bins div = {CoDiv}; bins store = {CoStore};
    }
    cp_distance: coverpoint s_dist {bins d[] = {[1 : MaxDist]}; bins far = {FarDist};}
    x_pair_distance: cross cp_producer, cp_consumer, cp_distance;
  endgroup
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on VARHIDDEN */

  cg_fp_hazard cg = new();

  longint cycle;
  longint prod_cycle[NumPregs];
  prod_e  prod_cls[NumPregs];
  bit     prod_known[NumPregs];

  initial begin
    cycle = 0;
    for (int i = 0; i < int'(NumPregs); i++) begin
      prod_cycle[i] = 0;
      prod_cls[i] = PrFma;
      prod_known[i] = 1'b0;
    end
  end

  function automatic bit fp_pipe(elm_uop_t u, output cons_e c);
    c = CoFma;
    if (u.fu == FuFma) c = CoFma;
    else if (u.fu == FuFmisc) c = CoMisc;
    else if (u.fu == FuFdiv) c = CoDiv;
    else return 1'b0;
    return 1'b1;
  endfunction

  task automatic sample_src(elm_preg_t p, cons_e c);
    longint d;
    if (!prod_known[p]) return;
    d = cycle - prod_cycle[p];
    if (d < 1) return;
    cg.sample(prod_cls[p], c, (d > longint'(MaxDist)) ? FarDist : int'(d));
  endtask

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int i = 0; i < int'(NumPregs); i++) prod_known[i] = 1'b0;
    end else begin
      cons_e c;
      // consumers first: a packet never reads the result of a packet of the same cycle
      for (int k = 0; k < int'(NumFp); k++) begin
        if (iss_fp_valid_i[k] && fp_pipe(iss_fp_uop_i[k], c)) begin
          if (iss_fp_uop_i[k].rs1_type == RtFp) sample_src(iss_fp_uop_i[k].prs1, c);
          if (iss_fp_uop_i[k].rs2_type == RtFp) sample_src(iss_fp_uop_i[k].prs2, c);
          if (iss_fp_uop_i[k].rs3_type == RtFp) sample_src(iss_fp_uop_i[k].prs3, c);
        end
      end
      if (iss_std_valid_i && (iss_std_uop_i.rs2_type == RtFp)) begin
        sample_src(iss_std_uop_i.prs2, CoStore);
      end
      // producers
      for (int k = 0; k < int'(NumFp); k++) begin
        if (iss_fp_valid_i[k] && fp_pipe(
                iss_fp_uop_i[k], c
            ) && (iss_fp_uop_i[k].rd_type == RtFp)) begin
          prod_known[iss_fp_uop_i[k].pdst] = 1'b1;
          prod_cycle[iss_fp_uop_i[k].pdst] = cycle;
          prod_cls[iss_fp_uop_i[k].pdst] = prod_e'(c);
        end
      end
      for (int k = 0; k < int'(NumAp); k++) begin
        if (iss_mem_valid_i[k] && (iss_mem_uop_i[k].fu == FuLd) &&
            (iss_mem_uop_i[k].rd_type == RtFp)) begin
          prod_known[iss_mem_uop_i[k].pdst] = 1'b1;
          prod_cycle[iss_mem_uop_i[k].pdst] = cycle;
          prod_cls[iss_mem_uop_i[k].pdst] = PrLoad;
        end
      end
      cycle++;
    end
  end
endmodule
