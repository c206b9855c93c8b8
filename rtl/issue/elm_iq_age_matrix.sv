// elm_iq_age_matrix: age matrix of an issue queue with oldest and second-oldest pick.
// older_q[i][j] is set when entry j was allocated before entry i. An entry allocated in
// dispatch slot s is younger than every entry already in the queue and than the entries of
// slots below s in the same group (slot 0 is oldest). For each request vector the module
// grants the oldest requester (no older requester) and the second oldest (exactly one older
// requester); both picks are one AND-OR level over the row, independent of each other, so the
// pick does not grow with the number of ports.
// Latency: allocation takes effect in the next cycle; the picks are combinational.
// Handshake: none.
module elm_iq_age_matrix #(
    parameter int unsigned N      = 8,  // queue entries
    parameter int unsigned Slots  = 2,  // allocations per cycle
    parameter int unsigned NumReq = 1   // request vectors picked independently
) (
    // Clock and reset
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Allocation: per dispatch slot a one-hot entry vector (or zero), slot 0 oldest
    input  logic [Slots-1:0][     N-1:0]  alloc_i,
    input  logic [     N-1:0]             occupied_i,  // entries valid before this allocation
    // Picks
    input  logic [NumReq-1:0][     N-1:0] req_i,       // request vectors
    output logic [NumReq-1:0][     N-1:0] oldest_o,    // one-hot oldest requester
    output logic [NumReq-1:0][     N-1:0] second_o     // one-hot second-oldest requester
);

  if (N < 2) begin : gen_chk_n
    $fatal(1, "elm_iq_age_matrix: N must be at least 2");
  end
  if (Slots < 1) begin : gen_chk_slots
    $fatal(1, "elm_iq_age_matrix: Slots must be at least 1");
  end

  logic [N-1:0] older_q[N];
  logic [N-1:0] older_d[N];
  logic [Slots-1:0][N-1:0] earlier_slots;  // entries allocated by lower slots
  logic [N-1:0] alloc_any;

  always_comb begin
    logic [N-1:0] acc;
    acc = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      earlier_slots[s] = acc;
      acc = acc | alloc_i[s];
    end
    alloc_any = acc;
  end

  // A new entry: older than it are all occupied entries and the earlier slots of the group.
  // Existing rows drop the newly allocated columns (a new entry is never older).
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      older_d[i] = older_q[i] & ~alloc_any;
      for (int unsigned s = 0; s < Slots; s++) begin
        if (alloc_i[s][i]) begin
          older_d[i] = (occupied_i | earlier_slots[s]) & ~(N'(1) << i);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < N; i++) begin
        older_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        older_q[i] <= older_d[i];
      end
    end
  end

  // One bit set: nonzero, and clearing the lowest set bit leaves zero.
  function automatic logic exactly_one(input logic [N-1:0] v);
    return (v != '0) && ((v & (v - N'(1))) == '0);
  endfunction

  always_comb begin
    for (int unsigned r = 0; r < NumReq; r++) begin
      for (int unsigned i = 0; i < N; i++) begin
        oldest_o[r][i] = req_i[r][i] && ((req_i[r] & older_q[i]) == '0);
        second_o[r][i] = req_i[r][i] && exactly_one(req_i[r] & older_q[i]);
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar r = 0; r < NumReq; r++) begin : gen_sva
    a_oldest_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(oldest_o[r]))
    else $error("elm_iq_age_matrix: oldest pick not one-hot");
    a_second_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(second_o[r]))
    else $error("elm_iq_age_matrix: second pick not one-hot");
    a_pick_disjoint :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (oldest_o[r] & second_o[r]) == '0)
    else $error("elm_iq_age_matrix: oldest and second pick the same entry");
  end
  for (genvar s = 0; s < Slots; s++) begin : gen_sva_alloc
    a_alloc_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(alloc_i[s]))
    else $error("elm_iq_age_matrix: allocation vector not one-hot");
    a_alloc_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (alloc_i[s] & occupied_i) == '0)
    else $error("elm_iq_age_matrix: allocation of an occupied entry");
  end
`endif

endmodule
