// elm_tlb_err: parity error events and background scrub of a micro-TLB (elm_tlb).
// Lookup events: port p reports when one of the entries it matched fails its parity and no
// lower port reports that entry in the same cycle (so each bad entry gives one event, and two
// ports that find two bad entries in one cycle give two). Scrub: a pointer checks one entry
// per cycle; a valid entry that fails its parity and that no lookup reports in that cycle is
// invalidated (scrub_inval_o) and reported; after a report the scrub pauses ScrubGap cycles.
// Every source (each port, the scrub) registers its event and has its own queue in
// elm_mmu_err, which sends one event a cycle on err_o, so that no event is lost.
// Latency: an event leaves on err_o 2 cycles after its detection when it meets no other one.
// Bound: a bad entry that no lookup matches is reported within Entries + 2 cycles of its write
// when no other bad entry is found meanwhile (ScrubGap more for each one that is).
// Handshake: the events are one-cycle valid pulses (no back-pressure).
module elm_tlb_err
  import elm_pkg::*;
#(
    parameter int unsigned Entries  = 16,
    parameter int unsigned NumPorts = 1
) (
    // Clock and reset
    input  logic                                     clk_i,
    // The SVA disable iff samples this asynchronous reset (simulation only).
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Entries: valid, parity failing, page field as stored
    input  logic [Entries-1:0]                       ent_valid_i,
    input  logic [Entries-1:0]                       ent_bad_i,
    input  logic [Entries-1:0][PageNumW-1:0]         ent_page_i,
    // Lookups: the bad entries each port matched, and its address
    input  logic [NumPorts-1:0][Entries-1:0]         port_bad_i,
    input  logic [NumPorts-1:0][PaddrW-1:0]          port_addr_i,
    // Entry the scrub invalidates in this cycle (one-hot or zero)
    output logic [Entries-1:0]                       scrub_inval_o,
    // Corrected records toward the safety unit (one-cycle pulses)
    output elm_err_event_t                           err_o
);

  localparam int unsigned EntIdxW = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned ScrubGap = 4;  // cycles the scrub pauses after a report
  localparam int unsigned GapW = $clog2(ScrubGap);
  localparam int unsigned NumSrc = NumPorts + 1;
  // Syndrome of a scrub record: found by the scrub
  localparam logic [15:0] SynScrub = 16'h8000;

  if (Entries < 2) begin : gen_chk_entries
    $fatal(1, "elm_tlb_err: Entries must be at least 2");
  end
  if ((NumPorts < 1) || (NumPorts > 2)) begin : gen_chk_ports
    $fatal(1, "elm_tlb_err: NumPorts must be 1 or 2");
  end

  // Lookup events: each bad entry is reported by the lowest port that matched it
  logic [NumPorts-1:0] port_ev;
  logic [Entries-1:0]  lk_bad;

  always_comb begin
    lk_bad = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      port_ev[p] = |(port_bad_i[p] & ~lk_bad);
      lk_bad     = lk_bad | port_bad_i[p];
    end
  end

  // Scrub pointer: one entry a cycle, paused after a report
  logic [EntIdxW-1:0] sc_ptr_q;
  logic [GapW-1:0]    sc_hold_q;
  logic               sc_find;

  assign sc_find = (sc_hold_q == '0) && ent_valid_i[sc_ptr_q] && ent_bad_i[sc_ptr_q] &&
      !lk_bad[sc_ptr_q];

  always_comb begin
    scrub_inval_o = '0;
    scrub_inval_o[sc_ptr_q] = sc_find;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sc_ptr_q  <= '0;
      sc_hold_q <= '0;
    end else if (sc_hold_q != '0) begin
      sc_hold_q <= sc_hold_q - 1'b1;
    end else begin
      sc_ptr_q <= (sc_ptr_q == EntIdxW'(Entries - 1)) ? '0 : sc_ptr_q + 1'b1;
      if (sc_find) begin
        sc_hold_q <= GapW'(ScrubGap - 1);
      end
    end
  end

  // Registered events of the sources: the ports (address: the lookup's virtual address), then
  // the scrub (address: the stored page of the entry, as read)
  logic           [NumSrc-1:0] ev_valid_q;
  elm_err_event_t [NumSrc-1:0] ev_q;
  elm_err_event_t [NumSrc-1:0] ev;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_valid_q <= '0;
    end else begin
      ev_valid_q <= {sc_find, port_ev};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (port_ev[p]) begin
        ev_q[p]      <= '0;
        ev_q[p].src  <= ErrSrcTlb;
        ev_q[p].sev  <= SevCorrected;
        ev_q[p].addr <= port_addr_i[p];
      end
    end
    if (sc_find) begin
      ev_q[NumPorts]          <= '0;
      ev_q[NumPorts].src      <= ErrSrcTlb;
      ev_q[NumPorts].sev      <= SevCorrected;
      ev_q[NumPorts].addr     <= PaddrW'({ent_page_i[sc_ptr_q], {PageOffW{1'b0}}});
      ev_q[NumPorts].syndrome <= SynScrub;
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NumSrc; s++) begin
      ev[s]       = ev_q[s];
      ev[s].valid = ev_valid_q[s];
    end
  end

  // One queue per source, one event a cycle toward the safety unit
  elm_mmu_err #(
      .NumSrc(NumSrc),
      .Depth (4)
  ) u_queue (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .err_i (ev),
      .err_o (err_o)
  );

`ifndef SYNTHESIS
  a_scrub_new :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sc_find |-> !lk_bad[sc_ptr_q])
  else $error("elm_tlb_err: the scrub reports an entry a lookup reports");
`endif

endmodule
