// elm_coh_probe: line states for timed snoops and the coherence cover points (testbench only;
// bound into every elm_core by elm_coh_probe_bind). Every cycle it publishes in elm_coh_pkg
// one line per state (D-cache MSHR unsent, owing beats, sent with no beat in, with some beats
// in, with a beat forwarded to a load; write-back buffer; LR reservation; merge buffer; store
// queue; I-cache fetch; the head of the prefetch queue; a prefetch's refill owing beats),
// taking the entries in turn. At each snoop AC handshake it counts the state of the snooped
// line; at each
// snoop invalidation sent to the load queue it counts the race of the requirements: a load
// holds data of the line taken from a refill beat while an older load to the line (or of
// unknown address) has no data yet. Printed at the end as "COVER coh_<state> <count>".
module elm_coh_probe #(
    parameter elm_pkg::elm_cfg_t Cfg = elm_pkg::ElmCfgApplication,
    parameter int unsigned MbEntries = 4,
    localparam int unsigned NM = Cfg.DcacheMshrs,
    localparam int unsigned NW = Cfg.WbBufEntries,
    localparam int unsigned NL = Cfg.LdqEntries,
    localparam int unsigned NS = Cfg.StqEntries,
    localparam int unsigned NI = Cfg.IcacheMisses,
    localparam int unsigned DW = Cfg.DecodeWidth,
    localparam int unsigned LW = elm_pkg::PaddrW - 6
) (
    // clock and reset of the core
    input logic                                         clk_i,
    input logic                                         rst_ni,
    // snoop AC handshake at the core's port
    input logic                                         ac_hs_i,
    input elm_pkg::elm_snoop_ac_t                       ac_i,
    // D-cache MSHRs
    input logic                  [NM-1:0]               mshr_valid_i,
    input logic                  [NM-1:0]               mshr_sent_i,
    input logic                  [NM-1:0][3:0]          mshr_beat_i,
    input logic                  [NM-1:0][LW-1:0]       mshr_line_i,
    input logic                  [NM-1:0]               mshr_alloc_i,   // allocated this cycle
    // D-cache prefetcher: queue, allocation (pulse, MSHR), open snoop of the controller
    input logic                  [3:0]                  pf_q_valid_i,
    input logic                  [3:0][LW-1:0]          pf_q_line_i,
    input logic                                         pf_issue_i,
    input logic                  [2:0]                  pf_issue_id_i,
    input logic                                         pf_issue_snp_i, // its line's snoop open
    input elm_pkg::elm_dc_refill_t                      refill_i,
    // D-cache write-back buffer, LR reservation, merge buffer
    input logic                  [NW-1:0]               wb_valid_i,
    input logic                  [NW-1:0][LW-1:0]       wb_line_i,
    input logic                                         resv_valid_i,
    input logic                  [LW-1:0]               resv_line_i,
    input logic                  [MbEntries-1:0][1:0]   mb_state_i,
    input logic                  [MbEntries-1:0][LW+1:0] mb_row_i,
    // load queue, store queue, dispatch, snoop invalidations to the load queue
    input elm_lsu_pkg::lsu_lq_entry_t [NL-1:0]          lq_i,
    input logic                  [NL-1:0]               lq_valid_i,
    input elm_pkg::elm_ldq_idx_t                        lq_head_i,
    input logic                  [NL-1:0]               lq_mark_i,
    input elm_lsu_pkg::lsu_sq_entry_t [NS-1:0]          sq_i,
    input logic                  [NS-1:0]               sq_valid_i,
    input elm_pkg::elm_uop_t     [DW-1:0]               dis_uop_i,
    input logic                  [DW-1:0]               dis_valid_i,
    input logic                                         lsu_inv_valid_i,
    input logic                  [LW-1:0]               lsu_inv_line_i,
    // I-cache miss slots (state, line)
    input logic                  [NI-1:0][2:0]          ic_state_i,
    input logic                  [NI-1:0][LW-1:0]       ic_line_i
);
  import elm_pkg::*;
  import elm_lsu_pkg::*;
  import elm_coh_pkg::*;

  localparam logic [1:0] MbEmpty = 2'd0;
  localparam logic [2:0] IcSlotReq = 3'd3;
  localparam logic [2:0] IcSlotWait = 3'd4;

  typedef enum int {
    CovRefillUnsent,
    CovRefillWait,
    CovRefillFwd,
    CovRefillFwdInv,
    CovWriteBack,
    CovReserved,
    CovMergeBuf,
    CovStoreQueue,
    CovIcFetch,
    CovRace,
    CovLdqMark,
    CovPfQueued,
    CovPfAllocSnooped,
    CovPfInflight,
    CovNum
  } cov_e;

  string cov_name[CovNum] = '{
      "refill_unsent",
      "refill_owing_beats",
      "refill_forwarded",
      "refill_forwarded_inv",
      "writeback_buffer",
      "lr_reserved",
      "merge_buffer",
      "store_queue",
      "icache_fetch",
      "race_forwarded_older_pending",
      "ldq_snoop_mark",
      "pf_queued_line",
      "pf_alloc_under_snoop",
      "pf_refill_owing_beats"
  };

  longint unsigned cov[CovNum];
  bit fwd_mshr[NM];  // a refill beat of this MSHR went to a waiting load
  bit beat_ld[NL];  // this load took its data from a refill beat
  bit pf_mshr[NM];  // this MSHR was allocated by a prefetch
  int unsigned rr;

  initial begin
    for (int c = 0; c < int'(CovNum); c++) cov[c] = 0;
    for (int e = 0; e < int'(NM); e++) fwd_mshr[e] = 1'b0;
    for (int e = 0; e < int'(NM); e++) pf_mshr[e] = 1'b0;
    for (int i = 0; i < int'(NL); i++) beat_ld[i] = 1'b0;
    rr = 0;
  end

  function automatic logic [LW-1:0] lq_line(input lsu_lq_entry_t e);
    return {e.paddr_hi, e.vaddr[PageOffW-1:6]};
  endfunction

  function automatic bit lq_held(input lsu_lq_entry_t e);
    return e.exec && (e.state != LqMissWait);
  endfunction

  function automatic int unsigned age(input int unsigned i);
    return (i + NL - int'(lq_head_i[LdqIdxW-1:0])) % NL;
  endfunction

  // one published line per state, the entries taken in turn
  always @(posedge clk_i) begin
    for (int h = 0; h < int'(HintNum); h++) hint_valid[h] = 1'b0;
    if (rst_ni) begin
      rr++;
      for (int k = 0; k < int'(NM); k++) begin
        automatic int e = (k + int'(rr)) % int'(NM);
        if (mshr_valid_i[e] && !mshr_sent_i[e]) begin
          hint_valid[HintRefillUnsent] = 1'b1;
          hint_line[HintRefillUnsent] = mshr_line_i[e];
        end
        if (mshr_valid_i[e] && mshr_sent_i[e] && !(&mshr_beat_i[e])) begin
          hint_valid[HintRefillWait] = 1'b1;
          hint_line[HintRefillWait] = mshr_line_i[e];
        end
        if (mshr_valid_i[e] && fwd_mshr[e]) begin
          hint_valid[HintRefillFwd] = 1'b1;
          hint_line[HintRefillFwd] = mshr_line_i[e];
        end
        if (mshr_valid_i[e] && pf_mshr[e] && mshr_sent_i[e] && !(&mshr_beat_i[e])) begin
          hint_valid[HintPfRefill] = 1'b1;
          hint_line[HintPfRefill] = mshr_line_i[e];
        end
        if (mshr_valid_i[e] && mshr_sent_i[e] && (mshr_beat_i[e] == '0)) begin
          hint_valid[HintRefillNoBeat] = 1'b1;
          hint_line[HintRefillNoBeat] = mshr_line_i[e];
        end
        if (mshr_valid_i[e] && mshr_sent_i[e] && (|mshr_beat_i[e]) && !(&mshr_beat_i[e])) begin
          hint_valid[HintRefillPartial] = 1'b1;
          hint_line[HintRefillPartial] = mshr_line_i[e];
        end
      end
      for (int k = 0; k < int'(NW); k++) begin
        automatic int e = (k + int'(rr)) % int'(NW);
        if (wb_valid_i[e]) begin
          hint_valid[HintWriteBack] = 1'b1;
          hint_line[HintWriteBack] = wb_line_i[e];
        end
      end
      hint_valid[HintPfQueue] = pf_q_valid_i[0];
      hint_line[HintPfQueue] = pf_q_line_i[0];
      hint_valid[HintReserved] = resv_valid_i;
      hint_line[HintReserved] = resv_line_i;
      for (int k = 0; k < int'(MbEntries); k++) begin
        automatic int e = (k + int'(rr)) % int'(MbEntries);
        if (mb_state_i[e] != MbEmpty) begin
          hint_valid[HintMergeBuf] = 1'b1;
          hint_line[HintMergeBuf] = mb_row_i[e][LW+1:2];
        end
      end
      for (int k = 0; k < int'(NS); k++) begin
        automatic int e = (k + int'(rr)) % int'(NS);
        if (sq_valid_i[e] && sq_i[e].addr_valid && !sq_i[e].device && !sq_i[e].exc_valid) begin
          hint_valid[HintStoreQueue] = 1'b1;
          hint_line[HintStoreQueue] = {sq_i[e].paddr_hi, sq_i[e].vaddr[PageOffW-1:6]};
        end
      end
      for (int k = 0; k < int'(NI); k++) begin
        if (ic_state_i[k] == IcSlotReq || ic_state_i[k] == IcSlotWait) begin
          hint_valid[HintIcFetch] = 1'b1;
          hint_line[HintIcFetch] = ic_line_i[k];
        end
      end
    end
  end

  // state of the snooped line at the AC handshake; refill-beat tracking; race cover
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (ac_hs_i) begin
        automatic logic [LW-1:0] l = LW'(ac_i.line_addr);
        automatic bit inv = (ac_i.op != SnoopClean);
        automatic bit [CovNum-1:0] hit = '0;
        for (int e = 0; e < int'(NM); e++) begin
          if (mshr_valid_i[e] && mshr_line_i[e] == l) begin
            if (!mshr_sent_i[e]) hit[CovRefillUnsent] = 1'b1;
            else if (!(&mshr_beat_i[e])) hit[CovRefillWait] = 1'b1;
            if (pf_mshr[e] && mshr_sent_i[e] && !(&mshr_beat_i[e])) hit[CovPfInflight] = 1'b1;
            if (fwd_mshr[e]) begin
              hit[CovRefillFwd] = 1'b1;
              if (inv) hit[CovRefillFwdInv] = 1'b1;
            end
          end
        end
        for (int e = 0; e < int'(NW); e++)
        if (wb_valid_i[e] && wb_line_i[e] == l) hit[CovWriteBack] = 1;
        for (int e = 0; e < 4; e++)
        if (pf_q_valid_i[e] && pf_q_line_i[e] == l) hit[CovPfQueued] = 1;
        if (resv_valid_i && resv_line_i == l) hit[CovReserved] = 1'b1;
        for (int e = 0; e < int'(MbEntries); e++) begin
          if (mb_state_i[e] != MbEmpty && mb_row_i[e][LW+1:2] == l) hit[CovMergeBuf] = 1'b1;
        end
        for (int e = 0; e < int'(NS); e++) begin
          if (sq_valid_i[e] && sq_i[e].addr_valid && !sq_i[e].device &&
              {sq_i[e].paddr_hi, sq_i[e].vaddr[PageOffW-1:6]} == l) begin
            hit[CovStoreQueue] = 1'b1;
          end
        end
        for (int k = 0; k < int'(NI); k++) begin
          if ((ic_state_i[k] == IcSlotReq || ic_state_i[k] == IcSlotWait) &&
              ic_line_i[k] == l) begin
            hit[CovIcFetch] = 1'b1;
          end
        end
        for (int c = 0; c < int'(CovNum); c++) if (hit[c]) cov[c]++;
      end
      if (lsu_inv_valid_i) begin
        automatic bit race = 1'b0;
        for (int y = 0; y < int'(NL); y++) begin
          if (lq_valid_i[y] && beat_ld[y] && lq_held(
                  lq_i[y]
              ) && lq_line(
                  lq_i[y]
              ) == lsu_inv_line_i) begin
            for (int x = 0; x < int'(NL); x++) begin
              if (lq_valid_i[x] && age(
                      x
                  ) < age(
                      y
                  ) && !lq_held(
                      lq_i[x]
                  ) && (!lq_i[x].addr_known || lq_line(
                      lq_i[x]
                  ) == lsu_inv_line_i)) begin
                race = 1'b1;
              end
            end
          end
        end
        if (race) cov[CovRace]++;
      end
      if (lq_mark_i != '0) cov[CovLdqMark]++;
      if (pf_issue_i && pf_issue_snp_i) cov[CovPfAllocSnooped]++;
      for (int e = 0; e < int'(NM); e++) begin
        if (mshr_alloc_i[e]) pf_mshr[e] = pf_issue_i && (int'(pf_issue_id_i) == e);
      end
      for (int i = 0; i < int'(NL); i++) begin
        if (lq_valid_i[i] && lq_i[i].state == LqMissWait && refill_i.valid && !refill_i.err &&
            refill_i.mshr_id == lq_i[i].mshr_id && refill_i.beat == lq_i[i].vaddr[5:4] &&
            !lq_i[i].second) begin
          beat_ld[i] = 1'b1;
          if (int'(refill_i.mshr_id) < int'(NM)) fwd_mshr[int'(refill_i.mshr_id)] = 1'b1;
        end
      end
      for (int e = 0; e < int'(NM); e++) if (!mshr_valid_i[e]) fwd_mshr[e] = 1'b0;
      for (int k = 0; k < int'(DW); k++) begin
        if (dis_valid_i[k] && (dis_uop_i[k].fu == FuLd || dis_uop_i[k].fu == FuAmo)) begin
          beat_ld[int'(dis_uop_i[k].ldq_idx[LdqIdxW-1:0])%NL] = 1'b0;
        end
      end
    end
  end

  final begin
    for (int c = 0; c < int'(CovNum); c++) $display("COVER coh_%s %0d", cov_name[c], cov[c]);
  end
endmodule
