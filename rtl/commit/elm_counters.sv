// elm_counters: machine counters and their CSRs: mcycle, minstret, mhpmcounter3-10 with
// mhpmevent3-10, mcountinhibit, and the read-only user views cycle, time, instret and
// hpmcounter3-31. mhpmcounter11-31 and mhpmevent11-31 read zero and ignore writes.
// Events come registered from the trap controller (one cycle after the cycle they describe);
// the units' performance events (perf_i) are registered here, so they too are added one cycle
// after their cycle. mhpmevent is WARL: a write of a value that is not an event selector
// (elm_hpm_event_e) stores zero, no event. A CSR write to a counter wins over the increment of
// its cycle: an hpm counter drops the events of the write cycle, which arrive one cycle later.
// The CSR instruction that writes minstret or an hpm counter does not count itself (its
// retirement arrives after its write), so the next instruction reads the value written.
// stop_i (debug mode with dcsr.stopcount) holds every counter.
// Access checks (privilege, counteren) are done by the CSR file; this module only decodes.
// Latency: rdata_o is combinational from raddr_i; writes take effect at the next edge.
module elm_counters
  import elm_isa_pkg::*;
  import elm_pkg::*;
  import elm_commit_pkg::*;
#(
    parameter int unsigned NumHpm = 8
) (
    // Clock and reset
    input  logic                clk_i,
    input  logic                rst_ni,
    // Debug mode with dcsr.stopcount (registered with the events): no counter increments
    input  logic                stop_i,
    // Commit events (registered) and time
    input  elm_commit_events_t  events_i,
    input  elm_perf_events_t    perf_i,    // from the units, registered here
    input  logic [63:0]         time_i,
    // CSR read port
    input  logic [CsrAddrW-1:0] raddr_i,
    output logic                hit_o,     // raddr_i is a CSR of this module
    output logic [63:0]         rdata_o,
    // CSR write port (already checked for legality)
    input  logic                we_i,
    input  logic [CsrAddrW-1:0] waddr_i,
    input  logic [63:0]         wdata_i
);

  if ((NumHpm < 1) || (NumHpm > 29)) begin : gen_chk_hpm
    $fatal(1, "elm_counters: NumHpm must be 1 to 29");
  end

  localparam logic [CsrAddrW-1:0] AddrMcycle = CsrAddrW'(CsrMcycle);
  localparam logic [CsrAddrW-1:0] AddrMinstret = CsrAddrW'(CsrMinstret);
  localparam logic [CsrAddrW-1:0] AddrInhibit = CsrAddrW'(CsrMcountinhibit);
  // Address ranges: machine counters, user counter views, mcountinhibit with the event
  // selectors. Each range is 32 addresses; the low bits are the counter number.
  localparam logic [CsrAddrW-1:0] AddrMcntFirst = CsrAddrW'(CsrMcycle);
  localparam logic [CsrAddrW-1:0] AddrMcntLast = CsrAddrW'(CsrMhpmcounter31);
  localparam logic [CsrAddrW-1:0] AddrUcntFirst = CsrAddrW'(CsrCycle);
  localparam logic [CsrAddrW-1:0] AddrUcntLast = CsrAddrW'(CsrHpmcounter31);
  localparam logic [CsrAddrW-1:0] AddrEventFirst = CsrAddrW'(CsrMcountinhibit);
  localparam logic [CsrAddrW-1:0] AddrEventLast = CsrAddrW'(CsrMhpmevent31);
  // Counter numbers (address offset within a range)
  localparam int unsigned CntNumW = 5;
  typedef logic [CntNumW-1:0] cnt_num_t;
  localparam int unsigned CntCycle = 32'(CsrCycle - CsrCycle);
  localparam int unsigned CntTime = 32'(CsrTime - CsrCycle);
  localparam int unsigned CntInstret = 32'(CsrInstret - CsrCycle);
  localparam int unsigned CntHpmFirst = 32'(CsrHpmcounter3 - CsrCycle);
  // There is no machine-mode view of time (mcycle + CntTime is not a CSR).
  localparam logic [CsrAddrW-1:0] AddrNoMtime = AddrMcntFirst + CsrAddrW'(CntTime);
  // mcountinhibit: CY, IR and one bit per implemented hpm counter; TM is zero.
  localparam logic [31:0] InhibitMask =
      32'(((64'd1 << (NumHpm + CntHpmFirst)) - 1) & ~(64'd1 << CntTime));

  logic [63:0]               mcycle_q;
  logic [63:0]               minstret_q;
  logic [63:0]               hpm_q    [NumHpm];
  elm_hpm_event_e            hpm_sel_q[NumHpm];
  logic [31:0]               inhibit_q;
  logic                      instret_skip_q;
  logic [NumHpm-1:0]         hpm_wr_q;    // written in the last cycle
  logic [NumHpm-1:0]         hpm_skip_q;  // written by a CSR uop that has not retired yet
  elm_perf_events_t          perf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_q <= '0;
    end else begin
      perf_q <= perf_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------------------
  // Counter number of a counter address or of an event selector.
  cnt_num_t rnum;
  cnt_num_t wnum;
  logic     r_cnt;
  logic     r_event;
  logic     w_mcnt;
  logic     w_ev_rng;
  logic     w_hpm_num;
  logic     w_hpm;
  logic     w_event;

  assign rnum      = raddr_i[CntNumW-1:0];
  assign wnum      = waddr_i[CntNumW-1:0];
  assign r_cnt     = ((raddr_i >= AddrMcntFirst) && (raddr_i <= AddrMcntLast)) ||
      ((raddr_i >= AddrUcntFirst) && (raddr_i <= AddrUcntLast));
  assign r_event   = (raddr_i >= AddrEventFirst) && (raddr_i <= AddrEventLast);
  assign w_mcnt    = (waddr_i >= AddrMcntFirst) && (waddr_i <= AddrMcntLast);
  assign w_ev_rng  = (waddr_i >= AddrEventFirst) && (waddr_i <= AddrEventLast);
  assign w_hpm_num = (wnum >= cnt_num_t'(CntHpmFirst)) && (wnum < cnt_num_t'(NumHpm + CntHpmFirst));
  assign w_hpm     = we_i && w_mcnt && w_hpm_num;
  assign w_event   = we_i && w_ev_rng && w_hpm_num;

  always_comb begin
    hit_o   = 1'b0;
    rdata_o = '0;
    if (r_cnt) begin
      // time has a user view only
      hit_o = (raddr_i != AddrNoMtime);
      if (rnum == cnt_num_t'(CntCycle)) begin
        rdata_o = mcycle_q;
      end else if (rnum == cnt_num_t'(CntTime)) begin
        rdata_o = time_i;
      end else if (rnum == cnt_num_t'(CntInstret)) begin
        rdata_o = minstret_q;
      end else begin
        for (int i = 0; i < NumHpm; i++) begin
          if (rnum == cnt_num_t'(i + CntHpmFirst)) begin
            rdata_o = hpm_q[i];
          end
        end
      end
    end else if (raddr_i == AddrInhibit) begin
      hit_o   = 1'b1;
      rdata_o = {32'd0, inhibit_q};
    end else if (r_event && (rnum >= cnt_num_t'(CntHpmFirst))) begin
      hit_o = 1'b1;
      for (int i = 0; i < NumHpm; i++) begin
        if (rnum == cnt_num_t'(i + CntHpmFirst)) begin
          rdata_o = 64'(hpm_sel_q[i]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Event amounts per selector value
  // ---------------------------------------------------------------------------------------
  // The commit's refetch event reaches the counters through perf_i (order_refetch), like the
  // events of the other units: ev.refetch is not used here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [2:0] event_amount(elm_hpm_event_e sel, elm_commit_events_t ev,
                                              elm_perf_events_t pe);
    unique case (sel)
      EvNoRetire:  return {2'd0, ev.no_retire};
      EvLoads:     return ev.loads;
      EvStores:    return ev.stores;
      EvBranches:  return ev.branches;
      EvException: return {2'd0, ev.exc_taken};
      EvInterrupt: return {2'd0, ev.irq_taken};
      EvFlush:     return {2'd0, ev.flush};
      EvRobEmpty:  return {2'd0, ev.rob_empty};
      EvHeadWait:  return {2'd0, ev.head_wait};
      EvRetired:   return ev.retired;
      EvBrMispredict: return {2'd0, pe.br_mispredict};
      EvIcMiss:       return {2'd0, pe.ic_miss};
      EvDcMiss:       return {2'd0, pe.dc_miss};
      EvItlbMiss:     return {2'd0, pe.itlb_miss};
      EvDtlbMiss:     return {2'd0, pe.dtlb_miss};
      EvL2tlbMiss:    return {2'd0, pe.l2tlb_miss};
      EvWalk:         return {2'd0, pe.walk};
      EvOrderRefetch: return {2'd0, pe.order_refetch};
      EvIqFullStall:  return {2'd0, pe.iq_full_stall};
      EvDcPrefetch:   return {2'd0, pe.dc_prefetch};
      EvRobFullStall: return {2'd0, pe.rob_full_stall};
      EvFqEmpty:      return {2'd0, pe.fq_empty};
      default:     return 3'd0;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------
  // Counters: write wins over increment
  // ---------------------------------------------------------------------------------------
  logic [2:0] instret_inc;

  // The writer of minstret retires after its write: its own retirement is not counted.
  assign instret_inc = events_i.retired - 3'(instret_skip_q && (events_i.retired != '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mcycle_q       <= '0;
      minstret_q     <= '0;
      inhibit_q      <= '0;
      instret_skip_q <= 1'b0;
    end else begin
      if (we_i && (waddr_i == AddrMcycle)) begin
        mcycle_q <= wdata_i;
      end else if (!inhibit_q[CntCycle] && !stop_i) begin
        mcycle_q <= mcycle_q + 64'd1;
      end
      if (we_i && (waddr_i == AddrMinstret)) begin
        minstret_q     <= wdata_i;
        instret_skip_q <= 1'b1;
      end else begin
        if (!inhibit_q[CntInstret] && !stop_i) begin
          minstret_q <= minstret_q + 64'(instret_inc);
        end
        if (events_i.retired != '0) begin
          instret_skip_q <= 1'b0;
        end
      end
      if (we_i && (waddr_i == AddrInhibit)) begin
        inhibit_q <= wdata_i[31:0] & InhibitMask;
      end
    end
  end

  // An hpm counter drops every event of its write cycle (commit and unit events alike arrive
  // one cycle later) and the commit events of its writer's retirement: the writer retires
  // alone, so those are its own (retirement, flush).
  for (genvar i = 0; i < NumHpm; i++) begin : gen_hpm
    logic               wr_this;
    logic               drop_own;
    elm_commit_events_t ev;
    elm_perf_events_t   pe;

    assign wr_this  = w_hpm && (wnum == cnt_num_t'(i + CntHpmFirst));
    assign drop_own = hpm_skip_q[i] && (events_i.retired != '0);
    assign ev       = (hpm_wr_q[i] || drop_own) ? '0 : events_i;
    assign pe       = hpm_wr_q[i] ? '0 : perf_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hpm_q[i]      <= '0;
        hpm_sel_q[i]  <= EvNone;
        hpm_wr_q[i]   <= 1'b0;
        hpm_skip_q[i] <= 1'b0;
      end else begin
        hpm_wr_q[i] <= wr_this;
        if (wr_this) begin
          hpm_skip_q[i] <= 1'b1;
        end else if (events_i.retired != '0) begin
          hpm_skip_q[i] <= 1'b0;
        end
        if (wr_this) begin
          hpm_q[i] <= wdata_i;
        end else if (!inhibit_q[i+CntHpmFirst] && !stop_i) begin
          hpm_q[i] <= hpm_q[i] + 64'(event_amount(hpm_sel_q[i], ev, pe));
        end
        if (w_event && (wnum == cnt_num_t'(i + CntHpmFirst))) begin
          hpm_sel_q[i] <= ((wdata_i[63:EventW] == '0) && (wdata_i[EventW-1:0] <= EvLast)) ?
              elm_hpm_event_e'(wdata_i[EventW-1:0]) : EvNone;
        end
      end
    end
  end

endmodule
