// elm_iq_age_matrix_props: properties of the issue-queue age matrix, checked against an
// allocation order kept here: ord_q[i][j] is set when entry j was allocated earlier entry i
// and both are still occupied (a reference order written from the header, updated from the
// allocation ports and the occupancy only).
// Each property is written twice: with FORMAL defined (SymbiYosys,
// dv/formal/elm_iq_age_matrix.sby) as an immediate assertion, otherwise as a concurrent
// assertion. Requests are from occupied entries (a request from a free entry has no claim).
//   p_oldest  with any request, oldest_o is the one requester with no older requester
//   p_second  with two or more requests, second_o is the one requester with exactly one
//             older requester; with fewer, second_o is zero
module elm_iq_age_matrix_props #(
    parameter int unsigned N      = 8,
    parameter int unsigned Slots  = 2,
    parameter int unsigned NumReq = 1
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic [Slots-1:0][     N-1:0]  alloc_i,
    input logic [     N-1:0]             occupied_i,
    input logic [NumReq-1:0][     N-1:0] req_i,
    input logic [NumReq-1:0][     N-1:0] oldest_o,
    input logic [NumReq-1:0][     N-1:0] second_o
);

  logic [N-1:0] ord_q[N];
  logic [NumReq-1:0] p_oldest;
  logic [NumReq-1:0] p_second;

  // Reference order: a new entry is younger than every occupied entry and than the entries
  // of lower slots in its group.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < N; i++) begin
        ord_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        logic [N-1:0] row;
        logic [N-1:0] earlier;
        row    = ord_q[i] & occupied_i;
        earlier = occupied_i;
        for (int unsigned s = 0; s < Slots; s++) begin
          if (alloc_i[s][i]) begin
            row = earlier & ~(N'(1) << i);
          end
          earlier = earlier | alloc_i[s];
        end
        ord_q[i] <= row;
      end
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < NumReq; r++) begin
      logic [N-1:0] exp_oldest;
      logic [N-1:0] exp_second;
      for (int unsigned i = 0; i < N; i++) begin
        int unsigned n_older;
        n_older = 0;
        for (int unsigned j = 0; j < N; j++) begin
          n_older = n_older + ((req_i[r][j] && ord_q[i][j]) ? 1 : 0);
        end
        exp_oldest[i] = req_i[r][i] && (n_older == 0);
        exp_second[i] = req_i[r][i] && (n_older == 1);
      end
      p_oldest[r] = ((req_i[r] & ~occupied_i) != '0) || (oldest_o[r] == exp_oldest);
      p_second[r] = ((req_i[r] & ~occupied_i) != '0) || (second_o[r] == exp_second);
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (&p_oldest);
      assert (&p_second);
    end
  end
`else
  a_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &p_oldest)
  else $error("elm_iq_age_matrix_props: oldest pick is not the oldest requester");

  a_second :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &p_second)
  else $error("elm_iq_age_matrix_props: second pick is not the second-oldest requester");
`endif

endmodule
