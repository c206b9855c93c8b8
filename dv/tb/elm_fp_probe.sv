// elm_fp_probe: FP load-to-use timing and the cover points of FP load speculation (testbench
// only; bound into every elm_core by elm_fp_probe_bind). For every FP load selected by the
// memory queue for an address pipe (I0, cycle l) it waits for the first select of a uop that
// reads the load's register in the FP file (an FP queue select, or the store-data select of
// an FP store, cycle c) and counts c - l cycles; a later select of the same load (its replay
// after a cancel) starts again. At the end of the run it prints
//   PERF fp_load_use: n <count> min <c> avg <c> max <c> at_min <count>
//   PERF fp_to_int: n <count> b2b <count>   FP-to-integer results written to the integer
//                                           write slot, and those written in the cycle after
//                                           another (one per cycle)
//   COVER fp_load_cancel: n <count>     FP load wakeups withdrawn by the LSU (M2)
//   COVER fp_spec_replay: n <count>     FP queue entries selected on a speculative FP load
//                                       wakeup and returned to waiting by its cancel
//   COVER fp_flush_in_shadow: n <count> cycles with a flush or mispredict while an FP queue
//                                       entry waits for its load speculation
// A test that must show a case checks the line (run_test.py --expect-log).
module elm_fp_probe #(
    parameter int unsigned NA = 2,  // address pipes
    parameter int unsigned NF = 8   // FP queue entries
) (
    // clock and reset of the core
    input logic                               clk_i,
    input logic                               rst_ni,
    // memory queue address selects (I0)
    input logic                  [NA-1:0]     mem_sel_valid_i,
    input elm_pkg::elm_uop_t     [NA-1:0]     mem_sel_uop_i,
    // store-data select (I0)
    input logic                               std_sel_valid_i,
    input elm_pkg::elm_uop_t                  std_sel_uop_i,
    // FP queue selects (I0)
    input logic                  [1:0]        fp_sel_valid_i,
    input elm_pkg::elm_uop_t     [1:0]        fp_sel_uop_i,
    // LSU load cancels (M2)
    input elm_pkg::elm_wakeup_t  [NA-1:0]     ld_cancel_i,
    // FP queue: entries returned to waiting by a cancel, entries waiting for resolution
    input logic                  [NF-1:0]     fp_replay_i,
    input logic                  [NF-1:0]     fp_pending_i,
    // FP-to-integer result into the integer write-back register
    input logic                               f2i_res_valid_i,
    // flush and registered branch resolution
    input logic                               flush_i,
    input logic                               br_kill_i
);
  import elm_pkg::*;

  longint unsigned cycle;
  longint unsigned sel_cyc[MaxPhysRegs];
  bit              waiting[MaxPhysRegs];
  longint unsigned n_use;
  longint unsigned sum_use;
  longint unsigned min_use;
  longint unsigned max_use;
  longint unsigned n_at_min;
  longint unsigned n_cancel;
  longint unsigned n_replay;
  longint unsigned n_flush;
  longint unsigned n_f2i;
  longint unsigned n_f2i_b2b;
  bit              f2i_q;

  initial begin
    cycle = 0;
    n_use = 0;
    sum_use = 0;
    min_use = '1;
    max_use = 0;
    n_at_min = 0;
    n_cancel = 0;
    n_replay = 0;
    n_flush = 0;
    n_f2i = 0;
    n_f2i_b2b = 0;
    f2i_q = 1'b0;
    for (int r = 0; r < MaxPhysRegs; r++) waiting[r] = 1'b0;
  end

  function automatic void use_reg(elm_preg_t r);
    longint unsigned d;
    if (!waiting[r]) return;
    waiting[r] = 1'b0;
    d = cycle - sel_cyc[r];
    n_use++;
    sum_use += d;
    if (d > max_use) max_use = d;
    if (d < min_use) begin
      min_use = d;
      n_at_min = 0;
    end
    if (d == min_use) n_at_min++;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // consumers first: a register selected as a load in this cycle is not read in it
      for (int k = 0; k < 2; k++) begin
        if (fp_sel_valid_i[k]) begin
          if (fp_sel_uop_i[k].rs1_type == RtFp) use_reg(fp_sel_uop_i[k].prs1);
          if (fp_sel_uop_i[k].rs2_type == RtFp) use_reg(fp_sel_uop_i[k].prs2);
          if (fp_sel_uop_i[k].rs3_type == RtFp) use_reg(fp_sel_uop_i[k].prs3);
        end
      end
      if (std_sel_valid_i && (std_sel_uop_i.rs2_type == RtFp)) use_reg(std_sel_uop_i.prs2);
      for (int p = 0; p < NA; p++) begin
        if (mem_sel_valid_i[p] && (mem_sel_uop_i[p].fu == FuLd) &&
            (mem_sel_uop_i[p].rd_type == RtFp)) begin
          sel_cyc[mem_sel_uop_i[p].pdst] = cycle;
          waiting[mem_sel_uop_i[p].pdst] = 1'b1;
        end
        if (ld_cancel_i[p].valid && ld_cancel_i[p].fp) n_cancel++;
      end
      for (int e = 0; e < NF; e++) begin
        if (fp_replay_i[e]) n_replay++;
      end
      if ((flush_i || br_kill_i) && (fp_pending_i != '0)) n_flush++;
      if (f2i_res_valid_i) n_f2i++;
      if (f2i_res_valid_i && f2i_q) n_f2i_b2b++;
      f2i_q = f2i_res_valid_i;
      if (flush_i) begin
        for (int r = 0; r < MaxPhysRegs; r++) waiting[r] = 1'b0;
      end
    end
    cycle++;
  end

  final begin
    if (n_use == 0) begin
      $display("PERF fp_load_use: n 0 min - avg - max - at_min 0");
    end else begin
      $display("PERF fp_load_use: n %0d min %0d avg %0.2f max %0d at_min %0d", n_use, min_use,
               real'(sum_use) / real'(n_use), max_use, n_at_min);
    end
    $display("PERF fp_to_int: n %0d b2b %0d", n_f2i, n_f2i_b2b);
    $display("COVER fp_load_cancel: n %0d", n_cancel);
    $display("COVER fp_spec_replay: n %0d", n_replay);
    $display("COVER fp_flush_in_shadow: n %0d", n_flush);
  end
endmodule
