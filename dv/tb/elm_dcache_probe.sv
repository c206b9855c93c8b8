// elm_dcache_probe: D-cache streaming accounting of the top-level testbench, bound into
// elm_core (elm_dcache_probe_bind.sv); reads the D-cache's own nets by hierarchical reference.
// Window: between the program's two reads of mcycle (the whole run when it reads it fewer
// than twice), as the CPI stack. At the end of the run it prints:
//   PERF dcache_mshr: lines <n> busy_avg <x> full_cycles <n> alloc_to_req <c> req_to_beat <c>
//     beats <c> last_to_free <c> occupancy <c>   (averages per refilled line, in cycles)
//   PERF dcache_prefetch: asked <n> queued <n> taken <n> issued <n>
//   PERF dcache_loads: hit <n> miss_new <n> miss_merge <n> nack <n> ldq_avg <x>
//   PERF dcache_bus: req_wait_cycles <n> beat_cycles <n>
//   PERF dcache_path: grant_to_ar <c> ar_to_r <c> r_to_beat <c>   (AXI handshakes, per line)
//   COVER pf_cross_queued <n>, COVER pf_xlat_ok <n>, COVER pf_xlat_drop <n>,
//   COVER pf_xlat_drop_after_marker <n>   (next-page prefetching)
// An MSHR is freed when its line moves into the fill line buffer (or a snoop drops it).
// Check (+pf_forbid_page=<hex page address> +pf_forbid_marker=<hex address>): once a committed
// store to the marker's dword reaches the D-cache, a refill read of the forbidden physical
// page fails the test (a prefetch through a translation SFENCE.VMA removed).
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
    input logic          [N-1:0]         free_i,       // entries freed this cycle
    input logic                          req_valid_i,
    input logic                          req_ready_i,
    input logic          [2:0]           req_id_i,
    input elm_pkg::elm_biu_rsp_t         rsp_i,
    // AXI: the ID the BIU gives a granted request, AR and R handshakes
    input logic          [3:0]           biu_alloc_id_i,
    input logic                          ar_fire_i,
    input logic          [3:0]           ar_id_i,
    input logic                          r_fire_i,
    input logic          [3:0]           r_id_i,
    // prefetcher
    input logic                          pf_asked_i,
    input logic                          pf_queued_i,
    input logic                          pf_taken_i,
    input logic                          pf_issued_i,
    // load responses
    input elm_pkg::elm_dc_ld_rsp_t [NP-1:0] ld_rsp_i,
    input logic          [NP-1:0]        ld_new_i,
    input logic          [7:0]           ldq_free_i,
    input elm_pkg::elm_csr_req_t         csr_req_i,
    // refill request address, committed stores, next-page prefetching
    input logic          [elm_pkg::PaddrW-1:0] req_addr_i,
    input logic                          st_hs_i,
    input logic          [elm_pkg::PaddrW-1:0] st_addr_i,
    input logic                          pf_cross_i,
    input logic                          xlat_rsp_valid_i,
    input logic                          xlat_rsp_ok_i
);
  bit in_window = 1'b1;
  int unsigned mcycle_reads = 0;
  longint unsigned cyc, busy_sum, full_cyc, lines, a2r, r2b, beats, l2f, occ;
  longint unsigned asked, queued, taken, issued, hit, miss_new, miss_merge, nack, ldq_sum;
  longint unsigned req_wait, beat_cyc, g2a, a2f, f2b;
  longint now = 0;  // free-running cycle count: the time stamps (cyc restarts with the window)
  longint t_alloc[N], t_req[N], t_first[N], t_last[N], t_ar[N], t_r[N];
  int axi_id[N];  // AXI ID of each sent entry
  bit wait_ar[N], wait_r[N];
  bit wait_first[N];  // request sent, first beat not yet in
  longint unsigned c_cross = 0, c_xok = 0, c_xdrop = 0, c_xdrop_m = 0;
  bit forbid_on = 1'b0, forbid_armed = 1'b0;
  logic [elm_pkg::PaddrW-1:0] forbid_page, forbid_marker;
  initial begin
    if ($value$plusargs(
            "pf_forbid_page=%h", forbid_page
        ) && $value$plusargs(
            "pf_forbid_marker=%h", forbid_marker
        )) begin
      forbid_on = 1'b1;
    end
  end
  always @(posedge clk_i) begin
    if (rst_ni) begin
      c_cross += pf_cross_i;
      if (xlat_rsp_valid_i && xlat_rsp_ok_i) c_xok++;
      if (xlat_rsp_valid_i && !xlat_rsp_ok_i) begin
        c_xdrop++;
        if (forbid_armed) c_xdrop_m++;
      end
      if (forbid_on && st_hs_i && st_addr_i[elm_pkg::PaddrW-1:3] ==
          forbid_marker[elm_pkg::PaddrW-1:3]) begin
        forbid_armed = 1'b1;
      end
      if (forbid_armed && req_valid_i && req_ready_i &&
          req_addr_i[elm_pkg::PaddrW-1:12] == forbid_page[elm_pkg::PaddrW-1:12]) begin
        $display("FAIL elm_dcache_probe: refill of %h after the marker store (a prefetch %s)",
                 req_addr_i, "through a removed translation)");
        $fatal(1, "forbidden refill");
      end
    end
  end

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
    g2a = 0;
    a2f = 0;
    f2b = 0;
  endfunction

  initial begin
    clear();
    for (int e = 0; e < N; e++) begin
      t_alloc[e] = 0;
      t_req[e]   = -1;
      t_first[e] = -1;
      t_last[e]  = -1;
      t_ar[e]    = -1;
      t_r[e]     = -1;
      axi_id[e]  = -1;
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
      for (int e = 0; e < N; e++) begin
        if (ar_fire_i && wait_ar[e] && axi_id[e] == int'(ar_id_i)) begin
          t_ar[e] = now;
          wait_ar[e] = 1'b0;
          wait_r[e] = 1'b1;
        end else if (r_fire_i && wait_r[e] && axi_id[e] == int'(r_id_i)) begin
          t_r[e] = now;
          wait_r[e] = 1'b0;
        end
      end
      for (int e = 0; e < N; e++) begin
        if (req_valid_i && req_ready_i && req_id_i == 3'(e)) begin
          axi_id[e] = int'(biu_alloc_id_i);
          wait_ar[e] = 1'b1;
        end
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
      for (int e = 0; e < N; e++) begin
        if (free_i[e] && in_window &&
            t_req[e] >= t_alloc[e] && t_first[e] >= t_req[e] && t_last[e] >= t_first[e] &&
            t_ar[e] >= t_req[e] && t_r[e] >= t_ar[e] && t_first[e] >= t_r[e]) begin
          lines++;
          g2a += longint'(t_ar[e] - t_req[e]);
          a2f += longint'(t_r[e] - t_ar[e]);
          f2b += longint'(t_first[e] - t_r[e]);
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
    $display("COVER pf_cross_queued %0d", c_cross);
    $display("COVER pf_xlat_ok %0d", c_xok);
    $display("COVER pf_xlat_drop %0d", c_xdrop);
    if (forbid_on) $display("COVER pf_xlat_drop_after_marker %0d", c_xdrop_m);
    $display("PERF dcache_path: grant_to_ar %0.2f ar_to_r %0.2f r_to_beat %0.2f", real'(g2a) / l,
             real'(a2f) / l, real'(f2b) / l);
  end
endmodule
