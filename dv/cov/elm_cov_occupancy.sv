// elm_cov_occupancy: functional coverage of queue occupancy in elm_core (testbench only).
// Samples once per core cycle out of reset: entries in use of the ROB, the integer and memory
// issue queues, the load and store queues (capacity minus the free count each unit reports to
// dispatch) and the fetch queue (16-byte packets held), each in the bins empty, low (1 to
// half), high (above half, below full) and full; and the number of valid instruction slots
// the front end presents to decode (D0), one bin per count. cg_occupancy_fp_mem samples the
// FP issue queue, the D-cache MSHRs and the write-back buffer in the bins empty, between
// and full.
// Latency: the free counts are those dispatch sees in the sampled cycle.
// Bound into elm_core by elm_cov_bind; reads the core's own signals only.
module elm_cov_occupancy #(
    parameter elm_pkg::elm_cfg_t Cfg = elm_pkg::ElmCfgApplication,
    localparam int unsigned W = Cfg.DecodeWidth,
    localparam int unsigned FqCntW = $clog2(Cfg.FetchQueueEntries + 1)
) (
    // clock and core-domain reset
    input logic                                clk_i,
    input logic                                rst_ni,
    // free counts toward dispatch
    input logic        [elm_pkg::RobIdxW:0]    rob_free_i,
    input logic        [               5:0]    int_iq_free_i,
    input logic        [               5:0]    mem_iq_free_i,
    input logic        [elm_pkg::LdqIdxW:0]    ldq_free_i,
    input logic        [elm_pkg::StqIdxW:0]    stq_free_i,
    // fetch queue packets held and D0 valid slots
    input logic        [        FqCntW-1:0]    fq_count_i,
    input logic        [             W-1:0]    fe_valid_i,
    // FP issue-queue free count, MSHRs and write-back buffer entries in use
    input logic        [               5:0]    fp_iq_free_i,
    input logic        [Cfg.DcacheMshrs-1:0]   mshr_valid_i,
    input logic        [Cfg.WbBufEntries-1:0]  wb_valid_i
);
  localparam int unsigned RobN = Cfg.RobEntries;
  localparam int unsigned IntN = Cfg.IntIqEntries;
  localparam int unsigned MemN = Cfg.MemIqEntries;
  localparam int unsigned LdqN = Cfg.LdqEntries;
  localparam int unsigned StqN = Cfg.StqEntries;
  localparam int unsigned FqN = Cfg.FetchQueueEntries;

  if ((RobN < 4) || (IntN < 4) || (MemN < 4) || (LdqN < 4) || (StqN < 4) || (FqN < 4))
  begin : gen_chk_depth
    $fatal(1, "elm_cov_occupancy: every queue needs at least 4 entries for four bins");
  end

  // The 5.052 linter sees the sample arguments and unused members (option, __Vint)
  // inside the generated covergroup class: not signals of this module.
  /* verilator lint_off VARHIDDEN */
  /* verilator lint_off UNUSEDSIGNAL */
  covergroup cg_occupancy with function sample (
      int unsigned s_rob,
      int unsigned s_int,
      int unsigned s_mem,
      int unsigned s_ldq,
      int unsigned s_stq,
      int unsigned s_fq,
      int unsigned s_slots
  );
    cp_rob: coverpoint s_rob {
      bins empty = {0};
      bins low = {[1 : RobN / 2]};
      bins high = {[RobN / 2 + 1 : RobN - 1]};
      bins full = {RobN};
    }
    cp_int_iq: coverpoint s_int {
      bins empty = {0};
      bins low = {[1 : IntN / 2]};
      bins high = {[IntN / 2 + 1 : IntN - 1]};
      bins full = {IntN};
    }
    cp_mem_iq: coverpoint s_mem {
      bins empty = {0};
      bins low = {[1 : MemN / 2]};
      bins high = {[MemN / 2 + 1 : MemN - 1]};
      bins full = {MemN};
    }
    cp_ldq: coverpoint s_ldq {
      bins empty = {0};
      bins low = {[1 : LdqN / 2]};
      bins high = {[LdqN / 2 + 1 : LdqN - 1]};
      bins full = {LdqN};
    }
    cp_stq: coverpoint s_stq {
      bins empty = {0};
      bins low = {[1 : StqN / 2]};
      bins high = {[StqN / 2 + 1 : StqN - 1]};
      bins full = {StqN};
    }
    cp_fetch_queue: coverpoint s_fq {
      bins empty = {0};
      bins low = {[1 : FqN / 2]};
      bins high = {[FqN / 2 + 1 : FqN - 1]};
      bins full = {FqN};
    }
    cp_d0_slots: coverpoint s_slots {bins slots[] = {[0 : W]};}
  endgroup
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on VARHIDDEN */

  localparam int unsigned FpN = Cfg.FpIqEntries;
  localparam int unsigned MshrN = Cfg.DcacheMshrs;
  localparam int unsigned WbN = Cfg.WbBufEntries;

  /* verilator lint_off VARHIDDEN */
  /* verilator lint_off UNUSEDSIGNAL */
  covergroup cg_occupancy_fp_mem with function sample (
      int unsigned s_fp, int unsigned s_mshr, int unsigned s_wb
  );
    cp_fp_iq: coverpoint s_fp {bins empty = {0}; bins between = {[1 : FpN - 1]}; bins full = {FpN};}
    cp_mshr: coverpoint s_mshr {
      bins empty = {0}; bins between = {[1 : MshrN - 1]}; bins full = {MshrN};
    }
    cp_wb_buf: coverpoint s_wb {
      bins empty = {0}; bins between = {[1 : WbN - 1]}; bins full = {WbN};
    }
  endgroup
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on VARHIDDEN */

  cg_occupancy cg = new();
  cg_occupancy_fp_mem cg_fm = new();

  always @(posedge clk_i) begin
    if (rst_ni) begin
      cg.sample(RobN - int'(rob_free_i), IntN - int'(int_iq_free_i), MemN - int'(mem_iq_free_i),
                LdqN - int'(ldq_free_i), StqN - int'(stq_free_i), int'(fq_count_i), $countones(
                fe_valid_i));
      cg_fm.sample(FpN - int'(fp_iq_free_i), $countones(mshr_valid_i), $countones(wb_valid_i));
    end
  end
endmodule
