// elm_ls_ref: reference-domain (clk_ref_i) part of the lockstep top: fault-group compare of the
// two cores' fault outputs with a tolerance, the lockstep fatal output register (four-phase
// with fatal_ack_i), the sticky safe-state request, and the port's corrected output of lock
// mode, combined from both copies.
// Compare: every signal but the first (corrected) is compared (in the lockstep top: the
// safe-state request; the fault classes are compared as core-domain counts); two levels that
// differ for FaultTol reference cycles set flt_mis_o, and fatal_o and req_o one edge later. A
// core-domain
// lockstep error (err_i) reaches fatal_o and req_o three reference edges after it rises (four
// when the first synchronizer flop resolves late).
// Corrected: a rise of either copy's corrected output is a corrected event of the port
// (corr_o, four-phase with corr_ack_i); a rise of the other copy within FaultTol reference
// cycles is the same event (corr_both_o), one left alone for FaultTol cycles sets corr_a_o or
// corr_b_o (sticky): which copy corrected.
// Self-test: the first rising edge of the synchronized selftest_i forces a difference on the
// first compared signal until flt_mis_o is set.
module elm_ls_ref #(
    parameter int unsigned NumSig   = 4,  // compared fault signals
    parameter int unsigned FaultTol = 4   // reference cycles two levels may differ
) (
    input  logic              clk_ref_i,    // reference clock
    input  logic              rst_ref_ni,   // reference-domain reset (synchronized)
    input  logic              en_i,         // lock mode (static after reset, any domain)
    input  logic              err_i,        // core-domain lockstep error (asynchronous)
    input  logic              selftest_i,   // core-domain self-test applied (asynchronous)
    input  logic [NumSig-1:0] sig_a_i,      // main core's fault outputs
    input  logic [NumSig-1:0] sig_b_i,      // checker's fault outputs
    input  logic              fatal_ack_i,  // fault_fatal_ack_i of the port
    input  logic              corr_ack_i,   // fault_corrected_ack_i of the port
    output logic              flt_mis_o,    // fault-group mismatch (sticky)
    output logic              corr_o,       // corrected output of the port (four-phase)
    output logic              corr_a_o,     // a correction of the main core alone (sticky)
    output logic              corr_b_o,     // a correction of the checker alone (sticky)
    output logic              corr_both_o,  // a correction of both copies (sticky)
    output logic              fatal_o,      // lockstep fatal (four-phase)
    output logic              req_o         // lockstep safe-state request (sticky)
);

  localparam int unsigned CntW = 4;
  localparam int unsigned SigCorr = 0;  // the corrected output: combined, not compared
  localparam int unsigned SigFirstCmp = 1;  // first compared signal (self-test target)

  if (FaultTol < 2 || FaultTol > 15) begin : gen_chk_tol
    $fatal(1, "elm_ls_ref: FaultTol must be 2 to 15");
  end
  if (NumSig < 2) begin : gen_chk_sig
    $fatal(1, "elm_ls_ref: the corrected output and at least one compared signal");
  end

  logic en, err, selftest;

  elm_sync u_sync_en (
      .clk_i (clk_ref_i),
      .rst_ni(rst_ref_ni),
      .d_i   (en_i),
      .q_o   (en)
  );

  elm_sync u_sync_err (
      .clk_i (clk_ref_i),
      .rst_ni(rst_ref_ni),
      .d_i   (err_i),
      .q_o   (err)
  );

  elm_sync u_sync_st (
      .clk_i (clk_ref_i),
      .rst_ni(rst_ref_ni),
      .d_i   (selftest_i),
      .q_o   (selftest)
  );

  // Fault-group compare: both copies sampled, consecutive differing cycles counted per signal
  logic [NumSig-1:0] sig_a_q, sig_b_q, diff;
  logic [NumSig-1:0][CntW-1:0] cnt_q, cnt_d;
  logic [NumSig-1:0] tol_hit;
  logic st_seen_q, st_force_q, flt_mis_q;

  always_comb begin
    diff              = en ? (sig_a_q ^ sig_b_q) : '0;
    diff[SigCorr]     = 1'b0;
    diff[SigFirstCmp] = diff[SigFirstCmp] || st_force_q;
    for (int i = 0; i < int'(NumSig); i++) begin
      tol_hit[i] = (cnt_q[i] == CntW'(FaultTol));
      if (!diff[i]) cnt_d[i] = '0;
      else if (tol_hit[i]) cnt_d[i] = cnt_q[i];
      else cnt_d[i] = cnt_q[i] + CntW'(1);
    end
  end

  always_ff @(posedge clk_ref_i or negedge rst_ref_ni) begin
    if (!rst_ref_ni) begin
      sig_a_q    <= '0;
      sig_b_q    <= '0;
      cnt_q      <= '0;
      st_seen_q  <= 1'b0;
      st_force_q <= 1'b0;
      flt_mis_q  <= 1'b0;
    end else begin
      sig_a_q    <= sig_a_i;
      sig_b_q    <= sig_b_i;
      cnt_q      <= cnt_d;
      st_seen_q  <= st_seen_q || selftest;
      st_force_q <= (st_force_q || (selftest && !st_seen_q)) && !flt_mis_q;
      flt_mis_q  <= flt_mis_q || (|tol_hit);
    end
  end

  assign flt_mis_o = flt_mis_q;

  // Corrected events of lock mode: a rise of one copy opens a window of FaultTol cycles in
  // which a rise of the other copy is the same event. The port's output takes one event per
  // window (split mode: the main core's output as it is).
  logic rise_a, rise_b, open_a_q, open_b_q, open_a_d, open_b_d, corr_ev, corr_match;
  logic exp_a, exp_b;
  logic [CntW-1:0] age_a_q, age_b_q;
  logic corr_q, corr_pend_q, corr_a_q, corr_b_q, corr_both_q;

  assign rise_a     = sig_a_i[SigCorr] && !sig_a_q[SigCorr];
  assign rise_b     = en && sig_b_i[SigCorr] && !sig_b_q[SigCorr];
  assign exp_a      = open_a_q && (age_a_q == CntW'(FaultTol));
  assign exp_b      = open_b_q && (age_b_q == CntW'(FaultTol));
  assign corr_match = (rise_a && (open_b_q || rise_b)) || (rise_b && open_a_q);
  assign corr_ev    = (rise_a && !open_b_q) || (rise_b && !open_a_q && !rise_a);

  always_comb begin
    open_a_d = open_a_q;
    open_b_d = open_b_q;
    if (open_a_q && (rise_b || exp_a)) open_a_d = 1'b0;
    else if (rise_a && !open_b_q && !rise_b) open_a_d = 1'b1;
    if (open_b_q && (rise_a || exp_b)) open_b_d = 1'b0;
    else if (rise_b && !open_a_q && !rise_a) open_b_d = 1'b1;
  end

  always_ff @(posedge clk_ref_i or negedge rst_ref_ni) begin
    if (!rst_ref_ni) begin
      open_a_q    <= 1'b0;
      open_b_q    <= 1'b0;
      age_a_q     <= '0;
      age_b_q     <= '0;
      corr_q      <= 1'b0;
      corr_pend_q <= 1'b0;
      corr_a_q    <= 1'b0;
      corr_b_q    <= 1'b0;
      corr_both_q <= 1'b0;
    end else begin
      open_a_q    <= open_a_d;
      open_b_q    <= open_b_d;
      age_a_q     <= (open_a_q && open_a_d) ? age_a_q + CntW'(1) : '0;
      age_b_q     <= (open_b_q && open_b_d) ? age_b_q + CntW'(1) : '0;
      corr_a_q    <= corr_a_q || (en && exp_a && !rise_b);
      corr_b_q    <= corr_b_q || (exp_b && !rise_a);
      corr_both_q <= corr_both_q || corr_match;
      // four-phase: fall on the acknowledge, an event while it is high waits for its fall
      if (corr_ack_i) begin
        corr_q      <= 1'b0;
        corr_pend_q <= corr_pend_q || corr_ev;
      end else begin
        corr_q      <= corr_q || corr_ev || corr_pend_q;
        corr_pend_q <= 1'b0;
      end
    end
  end

  assign corr_o      = en ? corr_q : sig_a_i[SigCorr];
  assign corr_a_o    = corr_a_q;
  assign corr_b_o    = corr_b_q;
  assign corr_both_o = corr_both_q;

  // Lockstep fatal: one four-phase episode per reset; the request is held until reset
  logic ev, fatal_q, fatal_done_q, req_q;

  assign ev = err || flt_mis_q;

  always_ff @(posedge clk_ref_i or negedge rst_ref_ni) begin
    if (!rst_ref_ni) begin
      fatal_q      <= 1'b0;
      fatal_done_q <= 1'b0;
      req_q        <= 1'b0;
    end else begin
      if (fatal_q && fatal_ack_i) begin
        fatal_q <= 1'b0;
      end else if (ev && !fatal_done_q && !fatal_ack_i) begin
        fatal_q      <= 1'b1;
        fatal_done_q <= 1'b1;
      end
      req_q <= req_q || ev;
    end
  end

  assign fatal_o = fatal_q;
  assign req_o   = req_q;

`ifndef SYNTHESIS
  a_fatal_rise_ack_low :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_ni) $rose(
      fatal_o
  ) |-> !$past(
      fatal_ack_i
  ))
  else $error("elm_ls_ref: lockstep fatal raised with the acknowledge high");
  a_fatal_fall_on_ack :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_ni) $fell(
      fatal_o
  ) |-> $past(
      fatal_ack_i
  ))
  else $error("elm_ls_ref: lockstep fatal fell without the acknowledge");
  a_corr_rise_ack_low :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_ni) $rose(
      corr_q
  ) |-> !$past(
      corr_ack_i
  ))
  else $error("elm_ls_ref: corrected output raised with the acknowledge high");
  a_corr_fall_on_ack :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_ni) $fell(
      corr_q
  ) |-> $past(
      corr_ack_i
  ))
  else $error("elm_ls_ref: corrected output fell without the acknowledge");
  a_corr_one_open :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_ni) !(open_a_q && open_b_q))
  else $error("elm_ls_ref: both copies' correction windows open");
  a_req_sticky :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_ni) req_o |=> req_o)
  else $error("elm_ls_ref: lockstep safe-state request dropped before reset");
`endif

endmodule
