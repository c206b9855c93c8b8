// elm_ls_ref: reference-domain (clk_ref_i) part of the lockstep top: fault-group compare of the
// two cores' fault outputs with a tolerance, the lockstep fatal output register (four-phase
// with fault_fatal_ack_i) and the sticky safe-state request.
// Latency: a core-domain lockstep error (err_i) reaches fatal_o and req_o three reference edges
// after it rises (four when the first synchronizer flop resolves late); two fault levels that
// differ for FaultTol reference cycles set flt_mis_o, and fatal_o and req_o one edge later.
// Self-test: the first rising edge of the synchronized selftest_i forces a difference on the
// first fault signal until flt_mis_o is set.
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
    output logic              flt_mis_o,    // fault-group mismatch (sticky)
    output logic              fatal_o,      // lockstep fatal (four-phase)
    output logic              req_o         // lockstep safe-state request (sticky)
);

  localparam int unsigned CntW = 4;

  if (FaultTol < 2 || FaultTol > 15) begin : gen_chk_tol
    $fatal(1, "elm_ls_ref: FaultTol must be 2 to 15");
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
    diff    = en ? (sig_a_q ^ sig_b_q) : '0;
    diff[0] = diff[0] || st_force_q;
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
  a_req_sticky :
  assert property (@(posedge clk_ref_i) disable iff (!rst_ref_ni) req_o |=> req_o)
  else $error("elm_ls_ref: lockstep safe-state request dropped before reset");
`endif

endmodule
