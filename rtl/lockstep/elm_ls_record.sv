// elm_ls_record: lockstep error flag and error record of the lockstep top (stage C3 of the
// lockstep chapter), clk_i domain.
// Latency: err_o and status_o are set one cycle after a group mismatch (grp_mis_i), the
// synchronized fault-group mismatch or the mode change arrives; sticky until reset.
// The error is held in two flops, OR-ed (an upset of one sets it, a stuck-at-0 of one is
// masked by the other). status_o.first holds the groups of the cycle the error was set.
// The corrected-fault bits (which copy corrected) are sticky reference-domain levels,
// synchronized here; they are no error.
// Handshakes: none.
module elm_ls_record
  import elm_ls_pkg::*;
(
    input  logic                       clk_i,         // core clock (free running)
    input  logic                       rst_ni,        // asynchronous reset, active low
    input  logic                       lock_i,        // mode sampled at reset
    input  logic [LsNumCoreGroups-1:0] grp_mis_i,     // core-domain group mismatches
    input  logic                       flt_mis_ref_i, // fault-group mismatch (clk_ref_i flop)
    input  logic                       mode_chg_i,    // mode input changed (synchronized)
    input  logic                       inject_i,      // self-test injection applied
    input  logic [2:0]                 corr_ref_i,    // {both, checker, main} (clk_ref_i)
    output logic                       err_o,         // lockstep error
    output elm_ls_status_t             status_o       // error record
);

  // the fault-group mismatch is a sticky level of the reference domain
  logic flt_mis;

  elm_sync u_sync_flt (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (flt_mis_ref_i),
      .q_o   (flt_mis)
  );

  logic [2:0] corr;

  for (genvar i = 0; i < 3; i++) begin : gen_sync_corr
    elm_sync u_sync_corr (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .d_i   (corr_ref_i[i]),
        .q_o   (corr[i])
    );
  end

  logic [LsNumGroups-1:0] grp_now;
  logic                   err_now;

  assign grp_now = {flt_mis, grp_mis_i};
  assign err_now = (|grp_now) || mode_chg_i;

  logic [1:0] err_q;
  logic selftest_q, mode_chg_q;
  logic [LsNumGroups-1:0] first_q, seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q      <= '0;
      selftest_q <= 1'b0;
      mode_chg_q <= 1'b0;
      first_q    <= '0;
      seen_q     <= '0;
    end else begin
      err_q      <= err_q | {2{err_now}};
      selftest_q <= selftest_q | inject_i;
      mode_chg_q <= mode_chg_q | mode_chg_i;
      seen_q     <= seen_q | grp_now;
      if (!(|err_q) && err_now) begin
        first_q <= grp_now;
      end
    end
  end

  assign err_o = |err_q;

  always_comb begin
    status_o          = '0;
    status_o.lock     = lock_i;
    status_o.err      = |err_q;
    status_o.selftest = selftest_q;
    status_o.mode_chg = mode_chg_q;
    status_o.first    = first_q;
    status_o.seen     = seen_q;
    status_o.corr_a    = corr[0];
    status_o.corr_b    = corr[1];
    status_o.corr_both = corr[2];
  end

`ifndef SYNTHESIS
  a_err_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_o |=> err_o)
  else $error("elm_ls_record: the lockstep error cleared without a reset");
  a_err_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_now |=> err_o)
  else $error("elm_ls_record: a mismatch did not set the lockstep error");
`endif

endmodule
