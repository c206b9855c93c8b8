// elm_safety_probe: safety checks and stimulus of the top-level testbench, bound into elm_core
// (elm_safety_probe_bind.sv), on the free-running core clock. Results go to the testbench
// through elm_safety_probe_pkg (error flag, end-of-test verdict, core clock enable).
// Injection: +safety_inj_rf=N, +safety_inj_fprf=N, +safety_inj_ic=N, +safety_inj_ictag=N,
// +safety_inj_dc=N, +safety_inj_dctag=N, +safety_inj_l2tlb=N, +safety_inj_wc=N,
// +safety_inj_itlb=N, +safety_inj_dtlb=N re-arm the integer or FP register file, I-cache data
// or tag, D-cache data or tag, L2 TLB, walk cache, ITLB or DTLB injection every N cycles while it
// is not armed (any index, a random bit; +safety_inj_dbl for
// two bits) by writing the injection CSRs through the safety unit's CSR write net
// u_safety.csr_wr (forced for one cycle per write, by an upward reference from the bind), the
// path a program's CSR write takes. Every array injected this way must have taken at least one
// injection (its register disarmed by the owner) by the end of the test.
// D-cache tag injections flip a bit of the tag field (entry bits 3 to 46): a flipped state
// bit of a clean line can read as Dirty, which the D-cache reports as uncorrected.
// +safety_expect_corr_src=S requires a corrected event of source S (elm_err_src_e) at the
// safety unit's inputs (a corrected record), +safety_no_unc forbids any uncorrected one.
// Latency: every uncorrected event (any source, at the safety unit one cycle after the read
// that detected it) is signalled in the first cycle, from its report on, in which
// fault_uncorrected is high and its acknowledge low; report to that cycle, plus the one cycle,
// is printed for the oldest unsignalled event (the worst of those signalled together) and must
// not exceed +safety_max_unc_latency (default 16, the specification's limit). An event reported
// while the acknowledge is high, or within 16 cycles after the output fell, is counted as back
// to back; +safety_expect_unc_b2b=N requires at least N such measured events.
// Race cover: cycles with an ECC completion and a mispredict kill at once, counted apart for
// the integer and the FP side (+safety_expect_race / +safety_expect_fp_race require one).
// +safety_expect_inj=N requires at least N injections used (done pulses);
// +safety_expect_src=S requires an error event of source S (elm_err_src_e) at the safety
// unit's inputs (the event that enters the records); the events per source are printed.
// +safety_expect_sleep requires core clock enable low in some cycle (WFI).
// +safety_expect_corrected / _uncorrected / _fatal require that output to have
// risen by the end of the test; end_verdict() returns "" or the reason of a failure.
package elm_safety_probe_pkg;
  bit probe_error = 1'b0;  // a check failed during the run
  bit core_clk_en = 1'b1;  // the core clock enable of the last cycle
  bit present = 1'b0;  // a probe is bound
  string end_reason = "";  // verdict at the end of the test ("" = pass)
endpackage

module elm_safety_probe (
    // core clock and reset
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    // error events at the safety unit and the fault outputs
    input  elm_pkg::elm_err_event_t [elm_pkg::NumErrPorts-1:0]  err_i,
    input  logic                                                fault_corrected_i,
    input  logic                                                fault_uncorrected_i,
    input  logic                                                fault_uncorrected_ack_i,
    input  logic                                                fault_fatal_i,
    // injection state, the ECC/mispredict race and the core clock enable
    input  elm_pkg::elm_inj_vec_t                               inj_i,
    input  logic                                                race_i,
    input  logic                                                race_fp_i,
    input  logic [elm_pkg::NumInjArrays-1:0]                    inj_done_i,
    input  logic                                                core_clk_en_i
);
  logic                        csr_wr_en_o;
  elm_pkg::elm_safety_csr_wr_t csr_wr_o;
  logic                        error_o;
  logic [elm_pkg::NumInjArrays-1:0] inj_armed_i;

  for (genvar a = 0; a < elm_pkg::NumInjArrays; a++) begin : gen_armed
    assign inj_armed_i[a] = inj_i[a].arm;
  end

  // Injection writes enter the safety unit's CSR write net (upward reference into elm_core).
  always @(csr_wr_en_o, csr_wr_o) begin
    if (csr_wr_en_o) force u_safety.csr_wr = csr_wr_o;
    else release u_safety.csr_wr;
  end

  always @(posedge clk_i) begin
    elm_safety_probe_pkg::present = 1'b1;
    elm_safety_probe_pkg::core_clk_en = core_clk_en_i;
    elm_safety_probe_pkg::probe_error = error_o;
    elm_safety_probe_pkg::end_reason = end_verdict();
  end
  localparam logic [3:0] OffInjSel = 4'h6;
  localparam logic [3:0] OffInjCtl = 4'hA;
  localparam int unsigned RfCodeBits = 72;
  localparam int unsigned IcDataBits = 128;
  localparam int unsigned IcTagBits = 45;
  localparam int unsigned DcDataBits = 144;  // one encoded row of two (72,64) words
  localparam int unsigned DcTagBits = 47;  // tag entry: tag, state, parity
  // Stored words of the MMU arrays: the entry and two parity bits (walk cache entry: level,
  // VPN[2:1], ASID, global, PPN)
  localparam int unsigned L2TlbBits = $bits(elm_pkg::elm_l2tlb_entry_t) + 2;
  localparam int unsigned WalkCacheBits = 1 + (elm_pkg::VpnW - elm_pkg::VpnLevelW) +
      elm_pkg::AsidW + 1 + elm_pkg::PageNumW + 2;
  // Micro-TLB entry and its parity bit
  localparam int unsigned MicroTlbBits = $bits(elm_pkg::elm_tlb_entry_t) + 1;

  int unsigned every[elm_pkg::NumInjArrays];
  int unsigned bits[elm_pkg::NumInjArrays];
  int unsigned lo[elm_pkg::NumInjArrays];  // lowest bit position injected
  int unsigned next_at[elm_pkg::NumInjArrays];
  int unsigned n_taken[elm_pkg::NumInjArrays];  // injections consumed (disarmed by the owner)
  logic [elm_pkg::NumInjArrays-1:0] armed_q;
  int exp_corr_src;
  bit no_unc;
  int unsigned n_corr_src, n_unc_events;
  int unsigned max_lat;
  bit dbl, exp_corr, exp_unc, exp_fatal, exp_race, exp_race_fp, exp_sleep;
  int unsigned exp_inj, n_done, n_race_fp;
  int exp_src;
  int unsigned n_src[16];
  int unsigned n_gated;
  longint cyc;
  longint unc_report;
  int unsigned n_inj, n_race, worst_lat, n_lat;
  int unsigned exp_b2b, n_b2b, worst_b2b;
  longint unc_fell;  // the last cycle in which the uncorrected output fell
  bit unc_b2b;  // the oldest unsignalled event came back to back
  bit seen_corr, seen_unc, seen_fatal;
  logic unc_q;
  longint unsigned rng;
  // pending two-write sequence: array, then control word
  int pend_arr;
  int pend_step;
  logic [63:0] pend_ctl;

  initial begin
    int unsigned seed;
    for (int a = 0; a < elm_pkg::NumInjArrays; a++) begin
      every[a] = 0;
      bits[a]  = 1;
      lo[a]    = 0;
    end
    void'($value$plusargs("safety_inj_rf=%d", every[elm_pkg::InjIntRf]));
    void'($value$plusargs("safety_inj_ic=%d", every[elm_pkg::InjIcData]));
    void'($value$plusargs("safety_inj_ictag=%d", every[elm_pkg::InjIcTag]));
    void'($value$plusargs("safety_inj_dc=%d", every[elm_pkg::InjDcData]));
    void'($value$plusargs("safety_inj_dctag=%d", every[elm_pkg::InjDcTag]));
    if (!$value$plusargs("safety_expect_corr_src=%d", exp_corr_src)) exp_corr_src = -1;
    no_unc = $test$plusargs("safety_no_unc");
    n_corr_src = 0;
    n_unc_events = 0;
    for (int a = 0; a < elm_pkg::NumInjArrays; a++) n_taken[a] = 0;
    void'($value$plusargs("safety_inj_fprf=%d", every[elm_pkg::InjFpRf]));
    void'($value$plusargs("safety_inj_l2tlb=%d", every[elm_pkg::InjL2Tlb]));
    void'($value$plusargs("safety_inj_wc=%d", every[elm_pkg::InjWalkCache]));
    void'($value$plusargs("safety_inj_itlb=%d", every[elm_pkg::InjItlb]));
    void'($value$plusargs("safety_inj_dtlb=%d", every[elm_pkg::InjDtlb]));
    bits[elm_pkg::InjItlb]   = MicroTlbBits;
    bits[elm_pkg::InjDtlb]   = MicroTlbBits;
    bits[elm_pkg::InjFpRf]   = RfCodeBits;
    bits[elm_pkg::InjL2Tlb]  = L2TlbBits;
    bits[elm_pkg::InjWalkCache] = WalkCacheBits;
    bits[elm_pkg::InjIntRf]  = RfCodeBits;
    bits[elm_pkg::InjIcData] = IcDataBits;
    bits[elm_pkg::InjIcTag]  = IcTagBits;
    bits[elm_pkg::InjDcData] = DcDataBits;
    bits[elm_pkg::InjDcTag]  = DcTagBits - 3;
    lo[elm_pkg::InjDcTag]    = 3;
    if (!$value$plusargs("safety_max_unc_latency=%d", max_lat)) max_lat = 16;
    if (!$value$plusargs("safety_expect_unc_b2b=%d", exp_b2b)) exp_b2b = 0;
    dbl       = $test$plusargs("safety_inj_dbl");
    exp_corr  = $test$plusargs("safety_expect_corrected");
    exp_unc   = $test$plusargs("safety_expect_uncorrected");
    exp_fatal = $test$plusargs("safety_expect_fatal");
    exp_race  = $test$plusargs("safety_expect_race");
    exp_race_fp = $test$plusargs("safety_expect_fp_race");
    if (!$value$plusargs("safety_expect_inj=%d", exp_inj)) exp_inj = 0;
    if (!$value$plusargs("safety_expect_src=%d", exp_src)) exp_src = -1;
    for (int k = 0; k < 16; k++) n_src[k] = 0;
    exp_sleep = $test$plusargs("safety_expect_sleep");
    n_gated   = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = 64'h5a17_c0de_0bad_f00d ^ longint'(seed);
  end

  function automatic int unsigned rnd(input int unsigned range);
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return (range == 0) ? 0 : int'(rng[63:32] % range);
  endfunction

  // bit position of the next injection into array a (lo[a] and up)
  function automatic logic [7:0] inj_pos(input int a);
    int unsigned pos;
    pos = lo[a] + rnd(bits[a]);
    return pos[7:0];
  endfunction

  function automatic bit any_unc_report();
    for (int p = 0; p < elm_pkg::NumErrPorts; p++) begin
      if (err_i[p].valid && (err_i[p].sev == elm_pkg::SevUncorrected)) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cyc <= 0;
      csr_wr_en_o <= 1'b0;
      csr_wr_o <= '0;
      error_o <= 1'b0;
      unc_report <= -1;
      unc_q <= 1'b0;
      unc_fell <= -1;
      unc_b2b <= 1'b0;
      pend_arr <= -1;
      pend_step <= 0;
      armed_q <= '0;
      for (int a = 0; a < elm_pkg::NumInjArrays; a++) next_at[a] <= every[a];
    end else begin
      cyc <= cyc + 1;
      // an armed register that disarms was taken by its array's next write
      armed_q <= inj_armed_i;
      for (int a = 0; a < elm_pkg::NumInjArrays; a++) begin
        if (armed_q[a] && !inj_armed_i[a]) n_taken[a]++;
      end
      for (int p = 0; p < elm_pkg::NumErrPorts; p++) begin
        if (err_i[p].valid && (err_i[p].sev == elm_pkg::SevCorrected) &&
            (int'(err_i[p].src) == exp_corr_src)) begin
          n_corr_src++;
        end
        if (err_i[p].valid && (err_i[p].sev != elm_pkg::SevCorrected)) n_unc_events++;
      end
      csr_wr_en_o <= 1'b0;
      // injection: select the array, then write its control word
      if (pend_arr >= 0) begin
        csr_wr_en_o <= 1'b1;
        csr_wr_o.valid <= 1'b1;
        if (pend_step == 0) begin
          csr_wr_o.off <= OffInjSel;
          csr_wr_o.wdata <= 64'(pend_arr);
          pend_step <= 1;
        end else begin
          csr_wr_o.off <= OffInjCtl;
          csr_wr_o.wdata <= pend_ctl;
          pend_arr <= -1;
          pend_step <= 0;
          n_inj++;
        end
      end else begin
        for (int a = 0; a < elm_pkg::NumInjArrays; a++) begin
          if (every[a] != 0 && cyc >= longint'(next_at[a]) && !inj_armed_i[a] && pend_arr < 0) begin
            pend_arr <= a;
            // arm, double, any index, bit position
            pend_ctl <= 64'(1) | (64'(dbl) << 1) | (64'(1) << 2) |
                (64'(inj_pos(a)) << 8);
            next_at[a] <= int'(cyc) + every[a];
            break;
          end
        end
      end
      // uncorrected-output latency: a report waits until the output is high, not acknowledged
      unc_q <= fault_uncorrected_i;
      if (unc_q && !fault_uncorrected_i) unc_fell <= cyc;
      if (any_unc_report() && unc_report < 0) begin
        if (fault_uncorrected_i && !fault_uncorrected_ack_i) begin
          n_lat++;
          if (worst_lat < 1) worst_lat = 1;
        end else begin
          unc_report <= cyc;
          unc_b2b <= fault_uncorrected_ack_i || (unc_fell >= 0 && cyc - unc_fell <= 16) ||
              (unc_q && !fault_uncorrected_i);
        end
      end
      if (fault_uncorrected_i && !fault_uncorrected_ack_i && unc_report >= 0) begin
        automatic int unsigned lat = int'(cyc - unc_report) + 1;
        automatic string note = unc_b2b ? ", back to back" : "";
        $display("SAFETY uncorrected output %0d core cycles after detection (limit %0d)%s", lat,
                 max_lat, note);
        n_lat++;
        if (lat > worst_lat) worst_lat = lat;
        if (unc_b2b) begin
          n_b2b++;
          if (lat > worst_b2b) worst_b2b = lat;
        end
        if (lat > max_lat) begin
          $display("ERROR %m: uncorrected output later than %0d core cycles", max_lat);
          error_o <= 1'b1;
        end
        unc_report <= -1;
      end
      if (race_i) n_race++;
      if (race_fp_i) n_race_fp++;
      for (int p = 0; p < elm_pkg::NumErrPorts; p++) begin
        if (err_i[p].valid) n_src[err_i[p].src]++;
      end
      for (int a = 0; a < elm_pkg::NumInjArrays; a++) begin
        if (inj_done_i[a]) n_done++;
      end
      if (!core_clk_en_i) n_gated++;
      seen_corr |= fault_corrected_i;
      seen_unc |= fault_uncorrected_i;
      seen_fatal |= fault_fatal_i;
    end
  end

  final begin
    $display("SAFETY injections %0d, ECC completion with mispredict %0d, corrected %0b", n_inj,
             n_race, seen_corr);
    $display("SAFETY injections used %0d, FP ECC completion with mispredict %0d", n_done,
             n_race_fp);
    for (int k = 1; k < 16; k++) begin
      if (n_src[k] != 0) $display("SAFETY error events of source %0d: %0d", k, n_src[k]);
    end
    $display("SAFETY core clock gated %0d cycles", n_gated);
    for (int a = 0; a < elm_pkg::NumInjArrays; a++) begin
      if (every[a] != 0) $display("SAFETY array %0d: injections taken %0d", a, n_taken[a]);
    end
    if (exp_corr_src >= 0) begin
      $display("SAFETY corrected events of source %0d: %0d", exp_corr_src, n_corr_src);
    end
    $display("SAFETY uncorrected %0b (latency worst %0d of %0d), fatal %0b", seen_unc, worst_lat,
             n_lat, seen_fatal);
    $display("SAFETY uncorrected back to back: %0d measured, latency worst %0d", n_b2b, worst_b2b);
    if (unc_report >= 0) $display("SAFETY an uncorrected event was never signalled");
  end

  function automatic string end_verdict();
    if (exp_corr && !seen_corr) return "no corrected fault output";
    if (exp_unc && !seen_unc) return "no uncorrected fault output";
    if (exp_unc && n_lat == 0) return "uncorrected output without a measured report";
    if (n_b2b < exp_b2b) return "fewer back-to-back uncorrected events than expected";
    if (exp_fatal && !seen_fatal) return "no fatal fault output";
    if (exp_race && n_race == 0) return "ECC completion never met a mispredict";
    if (exp_race_fp && n_race_fp == 0) return "FP ECC completion never met a mispredict";
    if (n_done < exp_inj) return "fewer injections used than expected";
    if (exp_src >= 0 && n_src[exp_src[3:0]] == 0) return "no error event of the expected source";
    if (exp_sleep && n_gated == 0) return "the core clock was never gated";
    for (int a = 0; a < elm_pkg::NumInjArrays; a++) begin
      if (every[a] != 0 && n_taken[a] == 0) return $sformatf("array %0d took no injection", a);
    end
    if (exp_corr_src >= 0 && n_corr_src == 0) return "no corrected event of the expected source";
    if (no_unc && n_unc_events != 0) return "an uncorrected or fatal event";
    return "";
  endfunction

endmodule
