// elm_dcache_probe: D-cache streaming accounting of the top-level testbench, bound into
// elm_core (elm_dcache_probe_bind.sv); reads the D-cache's own nets by hierarchical reference.
// Window: between the program's two reads of mcycle (the whole run when it reads it fewer
// than twice), as the CPI stack. At the end of the run it prints:
//   PERF dcache_mshr: lines <n> busy_avg <x> full_cycles <n> alloc_to_req <c> req_to_beat <c>
//     beats <c> last_to_free <c> occupancy <c>   (averages per refilled line, in cycles)
//   PERF dcache_prefetch: asked <n> queued <n> taken <n> issued <n>
//   PERF dcache_loads: hit <n> miss_new <n> miss_merge <n> nack <n> ldq_avg <x>
//   PERF dcache_bus: req_wait_cycles <n> beat_cycles <n>
// Testbench only; no product port.
module elm_dcache_probe #(
    parameter int unsigned N      = 8,  // MSHRs
    parameter int unsigned NP     = 2,  // load pipes
    parameter int unsigned LdqN   = 32  // load queue entries
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    // MSHR state and events
    input logic          [N-1:0]         valid_i,
    input logic          [N-1:0]         sent_i,
    input logic          [N-1:0]         alloc_i,
    input logic                          free_i,
    input logic          [2:0]           free_id_i,
    input logic                          req_valid_i,
    input logic                          req_ready_i,
    input logic          [2:0]           req_id_i,
    input elm_pkg::elm_biu_rsp_t         rsp_i,
    // prefetcher
    input logic                          pf_asked_i,
    input logic                          pf_queued_i,
    input logic                          pf_taken_i,
    input logic                          pf_issued_i,
    // load responses
    input elm_pkg::elm_dc_ld_rsp_t [NP-1:0] ld_rsp_i,
    input logic          [NP-1:0]        ld_new_i,
    input logic          [7:0]           ldq_free_i,
    input elm_pkg::elm_csr_req_t         csr_req_i
);
  bit in_window = 1'b1;
  int unsigned mcycle_reads = 0;
  longint unsigned cyc, busy_sum, full_cyc, lines, a2r, r2b, beats, l2f, occ;
  longint unsigned asked, queued, taken, issued, hit, miss_new, miss_merge, nack, ldq_sum;
  longint unsigned req_wait, beat_cyc;
  longint now = 0;  // free-running cycle count: the time stamps (cyc restarts with the window)
  longint t_alloc[N], t_req[N], t_first[N], t_last[N];
  bit wait_first[N];  // request sent, first beat not yet in

  function automatic void clear();
    cyc = 0;
    busy_sum = 0;
    full_cyc = 0;
    lines = 0;
    a2r = 0;
    r2b = 0;
    beats = 0;
    l2f = 0;
    occ = 0;
    asked = 0;
    queued = 0;
    taken = 0;
    issued = 0;
    hit = 0;
    miss_new = 0;
    miss_merge = 0;
    nack = 0;
    ldq_sum = 0;
    req_wait = 0;
    beat_cyc = 0;
  endfunction

  initial begin
    clear();
    for (int e = 0; e < N; e++) begin
      t_alloc[e] = 0;
      t_req[e]   = -1;
      t_first[e] = -1;
      t_last[e]  = -1;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (csr_req_i.valid && csr_req_i.read && (csr_req_i.addr == 12'hB00)) begin
        mcycle_reads++;
        if (mcycle_reads == 1) clear();
        else if (mcycle_reads == 2) in_window = 1'b0;
      end
      for (int e = 0; e < N; e++) begin
        if (alloc_i[e]) t_alloc[e] = now;
        if (req_valid_i && req_ready_i && req_id_i == 3'(e)) t_req[e] = now;
      end
      if (rsp_i.valid && int'(rsp_i.tag) < N) begin
        automatic int e = int'(rsp_i.tag);
        if (wait_first[e]) t_first[e] = now;
        wait_first[e] = 1'b0;
        if (rsp_i.last) t_last[e] = now;
      end
      for (int e = 0; e < N; e++) begin
        if (req_valid_i && req_ready_i && req_id_i == 3'(e)) wait_first[e] = 1'b1;
      end
      // Only an MSHR that went through a whole refill since its allocation is timed (one
      // freed without a bus read, or one whose stamps predate its allocation, is not).
      if (free_i && in_window) begin
        automatic int e = int'(free_id_i);
        if (t_req[e] >= t_alloc[e] && t_first[e] >= t_req[e] && t_last[e] >= t_first[e]) begin
          lines++;
          a2r += longint'(t_req[e] - t_alloc[e]);
          r2b += longint'(t_first[e] - t_req[e]);
          beats += longint'(t_last[e] - t_first[e]);
          l2f += longint'(now - t_last[e]);
          occ += longint'(now - t_alloc[e]);
        end
      end
      if (in_window) begin
        busy_sum += $countones(valid_i);
        if (&valid_i) full_cyc++;
        asked += pf_asked_i;
        queued += pf_queued_i;
        taken += pf_taken_i;
        issued += pf_issued_i;
        for (int p = 0; p < NP; p++) begin
          hit += ld_rsp_i[p].hit;
          miss_new += ld_new_i[p];
          miss_merge += ld_rsp_i[p].miss_ok && !ld_new_i[p];
          nack += ld_rsp_i[p].nack;
        end
        ldq_sum += longint'(LdqN) - longint'(ldq_free_i);
        if (req_valid_i && !req_ready_i) req_wait++;
        if (rsp_i.valid) beat_cyc++;
      end
      cyc++;
      now++;
    end
  end

  final begin
    automatic real l = (lines == 0) ? 1.0 : real'(lines);
    automatic real c = (cyc == 0) ? 1.0 : real'(cyc);
    $display("PERF dcache_mshr: lines %0d busy_avg %0.2f full_cycles %0d alloc_to_req %0.2f %s",
             lines, real'(busy_sum) / c, full_cyc, real'(a2r) / l,
             $sformatf("req_to_beat %0.2f beats %0.2f last_to_free %0.2f occupancy %0.2f",
                       real'(r2b) / l, real'(beats) / l, real'(l2f) / l, real'(occ) / l));
    $display("PERF dcache_prefetch: asked %0d queued %0d taken %0d issued %0d", asked, queued,
             taken, issued);
    $display("PERF dcache_loads: hit %0d miss_new %0d miss_merge %0d nack %0d ldq_avg %0.2f", hit,
             miss_new, miss_merge, nack, real'(ldq_sum) / c);
    $display("PERF dcache_bus: req_wait_cycles %0d beat_cycles %0d", req_wait, beat_cyc);
  end
endmodule
