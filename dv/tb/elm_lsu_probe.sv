// elm_lsu_probe: cover points of the load-store unit's split (misaligned) loads, counted from
// the load-queue results of the address pipes (testbench only; bound into every elm_lsu by
// elm_lsu_probe_bind). Per load-queue entry it remembers, from allocation on, whether the
// first pass of a split load took bytes from the store queue (fwd1) or waited for bytes from
// two stores (two1). It counts, and prints at the end of the run:
//   COVER lsu_split_fwd_both: n <count>    both passes took bytes from the store queue
//   COVER lsu_split_fwd_fault2: n <count>  first pass forwarded, second pass faulted
//   COVER lsu_split_two_fault2: n <count>  first pass needed two stores, second pass faulted
//   COVER lsu_split_fwd_pf2: n <count>     first pass forwarded, second pass page fault
//   COVER lsu_split_two_pf2: n <count>     first pass needed two stores, second pass page fault
// A test that must show such an event checks the line (run_test.py --expect-log). With
// +lsu_probe_trace every split-load result is printed (LSUPROBE lines) for debugging.
module elm_lsu_probe #(
    parameter elm_pkg::elm_cfg_t Cfg = elm_pkg::ElmCfgApplication,
    localparam int unsigned NP = Cfg.NumAddrPipes,
    localparam int unsigned NL = Cfg.LdqEntries,
    localparam int unsigned DW = Cfg.DecodeWidth
) (
    // clock and reset of the core
    input logic                                                clk_i,
    input logic                                                rst_ni,
    // dispatch into the load queue
    input elm_pkg::elm_uop_t            [DW-1:0]               dis_uop_i,
    input logic                         [DW-1:0]               dis_valid_i,
    // M2 results of the address pipes
    input elm_lsu_pkg::lsu_lq_upd_t     [NP-1:0]               upd_i
);
  import elm_isa_pkg::*;
  import elm_pkg::*;
  import elm_lsu_pkg::*;

  bit fwd1[NL];
  bit two1[NL];
  longint unsigned n_both;
  longint unsigned n_fwd_fault2;
  longint unsigned n_two_fault2;
  longint unsigned n_fwd_pf2;
  longint unsigned n_two_pf2;

  initial begin
    n_both = 0;
    n_fwd_fault2 = 0;
    n_two_fault2 = 0;
    n_fwd_pf2 = 0;
    n_two_pf2 = 0;
    for (int i = 0; i < NL; i++) begin
      fwd1[i] = 1'b0;
      two1[i] = 1'b0;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int p = 0; p < NP; p++) begin
        automatic int i = int'(upd_i[p].idx) % NL;
        if (upd_i[p].valid && !upd_i[p].state_only && upd_i[p].split) begin
          if ($test$plusargs("lsu_probe_trace"))
            $display(
                "LSUPROBE p%0d idx %0d pass2 %0d second %0d fwd %0d exc %0d state %0d",
                p,
                i,
                upd_i[p].pass2,
                upd_i[p].second,
                upd_i[p].fwd,
                upd_i[p].exc_valid,
                upd_i[p].state
            );
          if (!upd_i[p].pass2) begin
            if (upd_i[p].state == LqWaitDrain) two1[i] = 1'b1;
            if (upd_i[p].second && upd_i[p].fwd) fwd1[i] = 1'b1;
          end else if (upd_i[p].exc_valid) begin
            if (fwd1[i]) n_fwd_fault2++;
            if (two1[i]) n_two_fault2++;
            if (fwd1[i] && (upd_i[p].exc_cause == ExcLoadPage)) n_fwd_pf2++;
            if (two1[i] && (upd_i[p].exc_cause == ExcLoadPage)) n_two_pf2++;
          end else if ((upd_i[p].state == LqDone) && upd_i[p].fwd && fwd1[i]) begin
            n_both++;
          end
        end
      end
      for (int k = 0; k < DW; k++) begin
        if (dis_valid_i[k] && (dis_uop_i[k].fu == FuLd)) begin
          automatic int i = int'(dis_uop_i[k].ldq_idx[LdqIdxW-1:0]) % NL;
          fwd1[i] = 1'b0;
          two1[i] = 1'b0;
        end
      end
    end
  end

  final begin
    $display("COVER lsu_split_fwd_both: n %0d", n_both);
    $display("COVER lsu_split_fwd_fault2: n %0d", n_fwd_fault2);
    $display("COVER lsu_split_two_fault2: n %0d", n_two_fault2);
    $display("COVER lsu_split_fwd_pf2: n %0d", n_fwd_pf2);
    $display("COVER lsu_split_two_pf2: n %0d", n_two_pf2);
  end
endmodule
