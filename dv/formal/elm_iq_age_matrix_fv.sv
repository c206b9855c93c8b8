// elm_iq_age_matrix_fv: SymbiYosys harness of elm_iq_age_matrix with its checker. The
// harness keeps the occupancy: allocation (one-hot per slot, disjoint, to free entries only)
// sets entries, free_i clears any occupied ones. Reset is asserted in the first cycle.
module elm_iq_age_matrix_fv #(
    parameter int unsigned N     = 4,
    parameter int unsigned Slots = 2
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic [Slots-1:0][N-1:0]     alloc_i,
    input logic [     N-1:0]           free_i,
    input logic [     N-1:0]           req_i
);

  logic [N-1:0] occupied_q;
  logic [N-1:0] oldest;
  logic [N-1:0] second;
  logic [N-1:0] alloc_any;
  logic         init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    alloc_any = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      alloc_any = alloc_any | alloc_i[s];
    end
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    for (int unsigned s = 0; s < Slots; s++) begin
      assume ((alloc_i[s] & (alloc_i[s] - 1'b1)) == '0);
      assume ((alloc_i[s] & occupied_q) == '0);
      for (int unsigned t = 0; t < s; t++) begin
        assume ((alloc_i[s] & alloc_i[t]) == '0);
      end
    end
    assume ((req_i & ~occupied_q) == '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupied_q <= '0;
    end else begin
      occupied_q <= (occupied_q & ~free_i) | alloc_any;
    end
  end

  elm_iq_age_matrix #(
      .N     (N),
      .Slots (Slots),
      .NumReq(1)
  ) u_dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .alloc_i   (alloc_i),
      .occupied_i(occupied_q),
      .req_i     (req_i),
      .oldest_o  (oldest),
      .second_o  (second)
  );

  elm_iq_age_matrix_props #(
      .N     (N),
      .Slots (Slots),
      .NumReq(1)
  ) u_props (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .alloc_i   (alloc_i),
      .occupied_i(occupied_q),
      .req_i     (req_i),
      .oldest_o  (oldest),
      .second_o  (second)
  );

endmodule
