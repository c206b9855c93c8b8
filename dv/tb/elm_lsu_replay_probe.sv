// elm_lsu_replay_probe: outcome of every load pass in the M2 stage of one address pipe
// (testbench only; bound into every elm_lsu_pipe by elm_lsu_replay_probe_bind). It counts the
// live load passes (kind load, not a write-back of a held result) by their M2 outcome, in
// the priority order of the pipe: fault, DTLB miss, device, store-set wait, store data wait,
// drain wait, all bytes forwarded, D-cache nack, hit, miss accepted, other (a non-cacheable
// miss); a hit or forward of the first pass of a crossing load is counted as cross. The
// passes that end in LqReplay (nack, DTLB miss other than an A/D wait, which parks in
// LqWaitHead, cross and the waits replayed at once) are the replays of a load whose operands
// were ready. fwd_kept counts the forwards (fwd) whose
// store was a drained store kept by the store queue. Printed at the end of the run:
//   PERF lsu_m2 <instance>: loads <n> fault <n> tlb_miss <n> device <n> wait_addr <n>
//     wait_data <n> wait_drain <n> fwd <n> nack <n> hit <n> miss <n> other <n> cross <n>
//     fwd_kept <n>
// Counts cover the whole run (the perf programs' set-up and check code included).
module elm_lsu_replay_probe (
    // clock and reset of the core
    input logic                         clk_i,
    input logic                         rst_ni,
    // M2 op of the pipe, its live valid and the facts of its outcome
    input elm_lsu_pkg::lsu_pipe_t       m2_i,
    input logic                         live_i,
    input logic                         fault_i,
    input logic                         tlb_ok_i,
    input logic                         device_i,
    input logic                         pred_wait_i,
    input logic                         stall_data_i,
    input logic                         stall_drain_i,
    input logic                         need_cache_i,
    input logic                         first_cross_i,
    input logic                         kept_i,
    input elm_pkg::elm_dc_ld_rsp_t      rsp_i
);
  import elm_lsu_pkg::*;

  typedef enum int {
    CLoads,
    CFault,
    CTlb,
    CDev,
    CWaitAddr,
    CWaitData,
    CWaitDrain,
    CFwd,
    CNack,
    CHit,
    CMiss,
    COther,
    CCross,
    CKept,
    CNum
  } cnt_e;

  localparam string Names[CNum] = '{
      "loads",
      "fault",
      "tlb_miss",
      "device",
      "wait_addr",
      "wait_data",
      "wait_drain",
      "fwd",
      "nack",
      "hit",
      "miss",
      "other",
      "cross",
      "fwd_kept"
  };

  longint unsigned cnt[CNum];

  initial begin
    foreach (cnt[k]) cnt[k] = 0;
  end

  always @(posedge clk_i) begin
    if (rst_ni && live_i && (m2_i.kind == PkLoad)) begin
      cnt[CLoads]++;
      if (fault_i) cnt[CFault]++;
      else if (!tlb_ok_i) cnt[CTlb]++;
      else if (device_i) cnt[CDev]++;
      else if (pred_wait_i) cnt[CWaitAddr]++;
      else if (stall_data_i) cnt[CWaitData]++;
      else if (stall_drain_i) cnt[CWaitDrain]++;
      else if (!need_cache_i) begin
        if (first_cross_i) cnt[CCross]++;
        else cnt[CFwd]++;
        if (!first_cross_i && kept_i) cnt[CKept]++;
      end else if (rsp_i.nack) cnt[CNack]++;
      else if (rsp_i.hit) begin
        if (first_cross_i) cnt[CCross]++;
        else cnt[CHit]++;
      end else if (rsp_i.miss_ok) cnt[CMiss]++;
      else cnt[COther]++;
    end
  end

  final begin
    automatic string line = $sformatf("PERF lsu_m2 %m:");
    for (int k = 0; k < CNum; k++) line = {line, $sformatf(" %s %0d", Names[k], cnt[k])};
    $display("%s", line);
  end
endmodule
