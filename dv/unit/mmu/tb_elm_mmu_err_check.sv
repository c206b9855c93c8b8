// tb_elm_mmu_err_check: scoreboard of the MMU's error events. Every event of a source (the
// L2 TLB and each walk-cache lookup port, taken at the sources' outputs inside elm_mmu) must
// leave on the MMU's err_o once, with the same source, severity, address and syndrome, within
// MaxLat cycles; err_o carries nothing else. Counts the cycles in which two or more sources
// report together (n_multi) and the largest latency seen (worst_lat).
// Testbench only.
module tb_elm_mmu_err_check #(
    parameter int unsigned NumSrc = 2,
    parameter int unsigned MaxLat = 4
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    // events at the sources and at the MMU's error port
    input elm_pkg::elm_err_event_t [NumSrc-1:0]    src_i,
    input elm_pkg::elm_err_event_t                 out_i
);
  typedef struct {
    elm_pkg::elm_err_event_t ev;
    longint                  cyc;
  } pend_t;

  pend_t       pend[$];
  longint      cyc;
  int unsigned n_src_ev;
  int unsigned n_out_ev;
  int unsigned n_multi;
  int unsigned worst_lat;
  int unsigned n_bad;

  function automatic bit same(input elm_pkg::elm_err_event_t a, input elm_pkg::elm_err_event_t b);
    return (a.src == b.src) && (a.sev == b.sev) && (a.addr == b.addr) && (a.syndrome == b.syndrome);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cyc <= 0;
    end else begin
      automatic int unsigned n_now = 0;
      cyc <= cyc + 1;
      // the output first: an event leaves at the earliest one cycle after its report
      if (out_i.valid) begin
        automatic int found = -1;
        n_out_ev++;
        foreach (pend[i]) begin
          if (found < 0 && same(pend[i].ev, out_i)) found = i;
        end
        if (found < 0) begin
          $display("FAIL tb_elm_mmu: MMU error event (source %0d, address %h) with no source event",
                   out_i.src, out_i.addr);
          n_bad++;
        end else begin
          automatic int unsigned lat = int'(cyc - pend[found].cyc);
          if (lat > worst_lat) worst_lat = lat;
          pend.delete(found);
        end
      end
      foreach (pend[i]) begin
        if (cyc - pend[i].cyc > longint'(MaxLat)) begin
          $display("FAIL tb_elm_mmu: MMU error event (address %h) not sent within %0d cycles",
                   pend[i].ev.addr, MaxLat);
          n_bad++;
          pend.delete(i);
          break;
        end
      end
      for (int s = 0; s < NumSrc; s++) begin
        if (src_i[s].valid) begin
          pend.push_back('{ev: src_i[s], cyc: cyc});
          n_src_ev++;
          n_now++;
        end
      end
      if (n_now > 1) n_multi++;
    end
  end

  // "" when every source event left on err_o and nothing else did, else the reason
  function automatic string verdict();
    if (n_bad != 0) return $sformatf("%0d MMU error-event mismatches", n_bad);
    if (pend.size() != 0) return $sformatf("%0d MMU error events never sent", pend.size());
    if (n_out_ev != n_src_ev) return "MMU error-event counts differ";
    return "";
  endfunction

endmodule
