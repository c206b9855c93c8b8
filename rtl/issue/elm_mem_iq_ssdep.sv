// elm_mem_iq_ssdep: store-set dependences of the memory issue queue entries.
// A load or store whose store set has an in-flight last fetched store (the LSU's prediction,
// one cycle after dispatch) is not selected for an address pipe until that store's address
// part has been selected, in the way a source operand waits for its producer's wakeup. Each
// entry keeps one dependence bit per entry (an N x N matrix). In the cycle after allocation
// the prediction of the entry's dispatch slot is matched against the entries: a valid store
// whose store-queue index (with wrap bit) equals the predicted one, older than the entry (in
// an earlier group, or earlier in the same group) and whose address is not issued for good.
// In that cycle the entry is held when its slot hit the SSIT (hint, registered in the LSU),
// so a uop without a prediction is never held. Afterwards block_o[e] is high while a store it
// depends on waits for select; a store whose speculative issue is cancelled holds it again.
// A dependence bit is cleared when its store's address is issued for good or the store entry
// is freed, so a reused entry never inherits it. Every dependence points to an older uop.
// Latency: the store's select in t releases the dependent for select in t+1 (its M1 meets
// the store's M2 address write through the LSU's bypass).
module elm_mem_iq_ssdep
  import elm_pkg::*;
#(
    parameter int unsigned N = 24,  // entries
    parameter int unsigned W = 4    // dispatch slots
) (
    // Clock and reset
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Allocation of this cycle: entry vector of each dispatch slot (one-hot or zero)
    input  logic             [W-1:0][N-1:0] alloc_vec_i,
    // Entry state (registered)
    input  logic             [N-1:0]        valid_i,
    input  logic             [N-1:0]        is_store_i,     // fu == FuSt
    input  elm_stq_idx_t     [N-1:0]        stq_idx_i,
    input  logic             [N-1:0]        addr_wait_i,    // address part not selected
    input  logic             [N-1:0]        addr_pending_i, // address part not issued for good
    // Store-set prediction of the slots dispatched in the previous cycle
    input  elm_ssp_iq_pred_t [W-1:0]        pred_i,
    // Entries held from address select in this cycle
    output logic             [N-1:0]        block_o
);

  localparam int unsigned SlotW = (W > 1) ? $clog2(W) : 1;

  if (N < 2 || W < 1) begin : gen_chk_size
    $fatal(1, "elm_mem_iq_ssdep: at least two entries and one slot");
  end

  logic [N-1:0]            new_q;   // allocated in the previous cycle
  logic [N-1:0][SlotW-1:0] slot_q;  // its dispatch slot
  logic [N-1:0][N-1:0]     dep_q;   // dep_q[e][s]: entry e waits for store entry s
  logic [N-1:0]            alloc_any;
  logic [N-1:0][SlotW-1:0] alloc_slot;

  always_comb begin
    alloc_any  = '0;
    alloc_slot = '0;
    for (int unsigned s = 0; s < W; s++) begin
      for (int unsigned e = 0; e < N; e++) begin
        if (alloc_vec_i[s][e]) begin
          alloc_any[e]  = 1'b1;
          alloc_slot[e] = SlotW'(s);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Match of each slot's prediction against the stores in the queue (cycle after dispatch)
  // ---------------------------------------------------------------------------------------
  logic [W-1:0][N-1:0] match;

  always_comb begin
    for (int unsigned s = 0; s < W; s++) begin
      for (int unsigned e = 0; e < N; e++) begin
        match[s][e] = pred_i[s].valid && valid_i[e] && is_store_i[e] && addr_pending_i[e] &&
            (stq_idx_i[e] == pred_i[s].stq_idx) &&
            (!new_q[e] || (slot_q[e] < SlotW'(s)));
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Dependence matrix
  // ---------------------------------------------------------------------------------------
  logic [N-1:0]        keep;
  logic [N-1:0][N-1:0] dep_d;

  assign keep = valid_i & addr_pending_i;

  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      if (alloc_any[e]) begin
        dep_d[e] = '0;
      end else if (new_q[e]) begin
        dep_d[e] = match[slot_q[e]] & keep;
      end else begin
        dep_d[e] = dep_q[e] & keep;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_q <= '0;
      dep_q <= '0;
    end else begin
      new_q <= alloc_any;
      dep_q <= dep_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < N; e++) begin
      if (alloc_any[e]) begin
        slot_q[e] <= alloc_slot[e];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Hold
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      block_o[e] = (new_q[e] && pred_i[slot_q[e]].hint) || ((dep_q[e] & addr_wait_i) != '0);
    end
  end

`ifndef SYNTHESIS
  for (genvar e = 0; e < N; e++) begin : gen_sva
    a_dep_store :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (dep_q[e] & valid_i & ~is_store_i) == '0)
    else $error("elm_mem_iq_ssdep: dependence on an entry that is not a store");
    a_dep_not_self :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !dep_q[e][e])
    else $error("elm_mem_iq_ssdep: entry depends on itself");
  end
  for (genvar s = 0; s < W; s++) begin : gen_sva_slot
    a_valid_hint :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pred_i[s].valid |-> pred_i[s].hint)
    else $error("elm_mem_iq_ssdep: prediction without an SSIT hit");
    a_alloc_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(alloc_vec_i[s]))
    else $error("elm_mem_iq_ssdep: allocation vector not one-hot");
  end
`endif

endmodule
