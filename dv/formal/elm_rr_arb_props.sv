// elm_rr_arb_props: properties of elm_rr_arb.
// Each property is written twice: with FORMAL defined (SymbiYosys, dv/formal/elm_rr_arb.sby)
// as an immediate assertion over registered history, otherwise as a concurrent assertion
// (bound to every elm_rr_arb of the common-cell unit tests by elm_common_props_bind).
//   p_onehot  gnt_o is one-hot or zero
//   p_to_req  a grant goes only to a requester
//   p_valid   valid_o is high exactly when a request is pending, and then a grant is given
//   p_idx     gnt_idx_o is the index of the granted requester
//   p_fair    a request held until granted waits for fewer than N consumed grants to
//             other requesters (wait_q counts them)
module elm_rr_arb_props #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic [   N-1:0] req_i,
    input logic            advance_i,
    input logic [   N-1:0] gnt_o,
    input logic [IdxW-1:0] gnt_idx_o,
    input logic            valid_o
);

  localparam int unsigned WaitW = $clog2(N + 1);

  logic [N-1:0][WaitW-1:0] wait_q;
  logic [N-1:0]            fair_ok;
  logic                    p_onehot;
  logic                    p_to_req;
  logic                    p_valid;
  logic                    p_idx;
  logic                    p_fair;

  // Consumed grants to others while request i is pending (saturates at N)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        if (!req_i[i] || (gnt_o[i] && advance_i)) begin
          wait_q[i] <= '0;
        end else if (advance_i && valid_o && wait_q[i] != WaitW'(N)) begin
          wait_q[i] <= wait_q[i] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      fair_ok[i] = wait_q[i] < WaitW'(N);
    end
  end

  assign p_onehot = (gnt_o & (gnt_o - 1'b1)) == '0;
  assign p_to_req = (gnt_o & ~req_i) == '0;
  assign p_valid  = (valid_o == (req_i != '0)) && (valid_o == (gnt_o != '0));
  assign p_idx    = !valid_o || gnt_o[gnt_idx_o];
  assign p_fair   = &fair_ok;

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (p_onehot);
      assert (p_to_req);
      assert (p_valid);
      assert (p_idx);
      assert (p_fair);
    end
  end
`else
  a_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_onehot)
  else $error("elm_rr_arb_props: grant not one-hot");

  a_to_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_to_req)
  else $error("elm_rr_arb_props: grant without request");

  a_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_valid)
  else $error("elm_rr_arb_props: valid_o, requests and grant disagree");

  a_idx :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_idx)
  else $error("elm_rr_arb_props: gnt_idx_o is not the granted index");

  a_fair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_fair)
  else $error("elm_rr_arb_props: a held request waited for N grants to others");
`endif

endmodule
