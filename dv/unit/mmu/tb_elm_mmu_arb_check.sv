// tb_elm_mmu_arb_check: model of the MMU's service order (the MMU chapter, "Walkers": the
// slots take the L2 TLB, the walkers and the fill stage in a round-robin order; the first
// priority moves on when its slot is granted something or wants nothing). From the slots'
// requests (want_*_i, taken inside elm_mmu), the walkers' busy bits and the L2 TLB's ready,
// the model computes every cycle the grants the specification gives: the L2 TLB lookup to the
// first slot in priority order that wants one (when the L2 TLB is ready), each free walker,
// lowest first, to the slots that want a walk in priority order, the fill stage to the first
// slot that wants it; then it moves its own priority. A grant of the MMU that differs is a
// failure. The first priority out of reset is slot 0 (the ITLB). Counts the contested
// grants (two or more slots wanting one resource) and among them those whose winner is not
// the lowest-numbered slot that wanted it (n_rot_win: the priority had moved); the testbench
// requires both, so that the order was exercised. Testbench only.
module tb_elm_mmu_arb_check #(
    parameter int unsigned NumSrc = 3,
    parameter int unsigned NW = 2,
    localparam int unsigned WkrW = (NW > 1) ? $clog2(NW) : 1
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    // requests of the slots and the resources' state
    input logic [NumSrc-1:0]                 want_l2_i,
    input logic [NumSrc-1:0]                 want_walk_i,
    input logic [NumSrc-1:0]                 want_fill_i,
    input logic                              l2_ready_i,
    input logic [NW-1:0]                     wk_busy_i,
    // grants of the MMU
    input logic [NumSrc-1:0]                 gnt_l2_i,
    input logic [NumSrc-1:0]                 gnt_walk_i,
    input logic [NumSrc-1:0][WkrW-1:0]       gnt_wkr_i,
    input logic [NumSrc-1:0]                 gnt_fill_i
);
  int unsigned prio;
  int unsigned n_cycles;
  int unsigned n_contest;
  int unsigned n_rot_win;
  int unsigned n_bad;

  // First slot in priority order (from prio) whose request bit is set; -1 when none
  function automatic int first_in_order(input logic [NumSrc-1:0] want, input int unsigned p);
    for (int unsigned k = 0; k < NumSrc; k++) begin
      automatic int unsigned s = (p + k) % NumSrc;
      if (want[s]) return int'(s);
    end
    return -1;
  endfunction

  // Lowest slot number whose request bit is set; -1 when none
  function automatic int lowest(input logic [NumSrc-1:0] want);
    for (int unsigned s = 0; s < NumSrc; s++) begin
      if (want[s]) return int'(s);
    end
    return -1;
  endfunction

  function automatic int unsigned ones(input logic [NumSrc-1:0] v);
    int unsigned n = 0;
    for (int unsigned s = 0; s < NumSrc; s++) n += int'(v[s]);
    return n;
  endfunction

  task automatic mismatch(input string what);
    n_bad++;
    if (n_bad <= 10) begin
      $display("FAIL tb_elm_mmu: service order: %s (cycle %0d, first priority slot %0d)", what,
               n_cycles, prio);
    end
  endtask

  // A grant vector against the model's: the resource, the grants, the expected, the requests
  task automatic check_gnt(input string what, input logic [NumSrc-1:0] got,
                           input logic [NumSrc-1:0] exp, input logic [NumSrc-1:0] req);
    if (got != exp) begin
      mismatch($sformatf("%s granted to %b, expected %b (requests %b)", what, got, exp, req));
    end
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio <= 0;
    end else begin
      automatic logic [NumSrc-1:0] e_l2 = '0;
      automatic logic [NumSrc-1:0] e_walk = '0;
      automatic logic [NumSrc-1:0][WkrW-1:0] e_wkr = '0;
      automatic logic [NumSrc-1:0] e_fill = '0;
      automatic logic [NW-1:0] free = ~wk_busy_i;
      automatic int sel;
      automatic int unsigned n_free = 0;
      automatic int unsigned taken = 0;
      n_cycles++;
      // L2 TLB: one lookup a cycle
      sel = first_in_order(want_l2_i, prio);
      if (sel >= 0 && l2_ready_i) begin
        e_l2[sel] = 1'b1;
        if (ones(want_l2_i) > 1) begin
          n_contest++;
          if (sel != lowest(want_l2_i)) n_rot_win++;
        end
      end
      // Walkers: in priority order, each wanting slot takes the lowest free walker
      for (int unsigned w = 0; w < NW; w++) n_free += int'(free[w]);
      for (int unsigned k = 0; k < NumSrc; k++) begin
        automatic int unsigned s = (prio + k) % NumSrc;
        if (want_walk_i[s]) begin
          for (int unsigned w = 0; w < NW; w++) begin
            if (!e_walk[s] && free[w]) begin
              e_walk[s] = 1'b1;
              e_wkr[s] = WkrW'(w);
              free[w] = 1'b0;
            end
          end
        end
      end
      if ((n_free != 0) && (ones(want_walk_i) > n_free)) begin
        n_contest++;
        // the walkers went elsewhere than to the lowest-numbered wanting slots
        for (int unsigned s = 0; s < NumSrc; s++) begin
          if (want_walk_i[s]) begin
            if ((taken < n_free) && !e_walk[s]) begin
              n_rot_win++;
              break;
            end
            taken++;
          end
        end
      end
      // Fill stage: one result a cycle
      sel = first_in_order(want_fill_i, prio);
      if (sel >= 0) begin
        e_fill[sel] = 1'b1;
        if (ones(want_fill_i) > 1) begin
          n_contest++;
          if (sel != lowest(want_fill_i)) n_rot_win++;
        end
      end
      check_gnt("L2 TLB lookup", gnt_l2_i, e_l2, want_l2_i);
      check_gnt("walkers", gnt_walk_i, e_walk, want_walk_i);
      for (int unsigned s = 0; s < NumSrc; s++) begin
        if (e_walk[s] && gnt_walk_i[s] && (gnt_wkr_i[s] != e_wkr[s])) begin
          mismatch($sformatf("slot %0d given walker %0d, expected %0d", s, gnt_wkr_i[s], e_wkr[s]));
        end
      end
      check_gnt("fill stage", gnt_fill_i, e_fill, want_fill_i);
      // the first priority moves on when its slot is granted something or wants nothing
      if (e_l2[prio] || e_walk[prio] || e_fill[prio] ||
          !(want_l2_i[prio] || want_walk_i[prio] || want_fill_i[prio])) begin
        prio <= (prio + 1) % NumSrc;
      end
    end
  end

  // "" when every grant followed the order and the order was exercised, else the reason
  function automatic string verdict();
    if (n_bad != 0) return $sformatf("%0d grants out of the service order", n_bad);
    if (n_contest == 0) return "cover: no contested L2 TLB, walker or fill-stage grant";
    if (n_rot_win == 0) begin
      return "cover: no contested grant won by a slot other than the lowest-numbered one";
    end
    return "";
  endfunction

endmodule
