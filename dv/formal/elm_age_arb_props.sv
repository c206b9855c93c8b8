// elm_age_arb_props: properties of elm_age_arb (a combinational cell without a clock).
// Each property is written twice: with FORMAL defined (SymbiYosys, dv/formal/elm_age_arb.sby)
// as an immediate assertion, otherwise as a deferred immediate assertion (assert final; the
// cell has no clock for a concurrent one), bound to every elm_age_arb of the common-cell
// unit tests by elm_common_props_bind.
//   p_onehot  gnt_o is one-hot or zero
//   p_to_req  a grant goes only to a requester
//   p_valid   valid_o is high exactly when a request is pending, and then a grant is given
//   p_idx     gnt_idx_o is the index of the granted requester
//   p_oldest  when all requesting ages lie within half the age range of one of them (the
//             condition under which the age order is total), no requester is older than
//             the granted one, and every lower-indexed requester is younger
// The age order is written here from the header's definition: a is older than b when
// (b - a) modulo 2**AgeW is below 2**(AgeW-1) and not zero.
module elm_age_arb_props #(
    parameter int unsigned N = 4,
    parameter int unsigned AgeW = 8,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input logic [N-1:0]           req_i,
    input logic [N-1:0][AgeW-1:0] age_i,
    input logic [N-1:0]           gnt_o,
    input logic [IdxW-1:0]        gnt_idx_o,
    input logic                   valid_o
);

  localparam logic [AgeW-1:0] Half = AgeW'(1) << (AgeW - 1);

  function automatic logic older(input logic [AgeW-1:0] a, input logic [AgeW-1:0] b);
    logic [AgeW-1:0] ahead;
    ahead = b - a;
    return (ahead != '0) && (ahead < Half);
  endfunction

  logic p_onehot;
  logic p_to_req;
  logic p_valid;
  logic p_idx;
  logic p_oldest;
  logic in_window;

  // Some requester's age is a base from which every requesting age is less than Half ahead.
  always_comb begin
    in_window = 1'b0;
    for (int unsigned b = 0; b < N; b++) begin
      logic all_ahead;
      all_ahead = req_i[b];
      for (int unsigned j = 0; j < N; j++) begin
        if (req_i[j] && (AgeW'(age_i[j] - age_i[b]) >= Half)) begin
          all_ahead = 1'b0;
        end
      end
      in_window = in_window | all_ahead;
    end
  end

  always_comb begin
    p_oldest = 1'b1;
    for (int unsigned j = 0; j < N; j++) begin
      if (req_i[j] && valid_o && IdxW'(j) != gnt_idx_o) begin
        if (older(age_i[j], age_i[gnt_idx_o])) begin
          p_oldest = 1'b0;
        end
        if (IdxW'(j) < gnt_idx_o && !older(age_i[gnt_idx_o], age_i[j])) begin
          p_oldest = 1'b0;
        end
      end
    end
    p_oldest = p_oldest || !in_window;
  end

  assign p_onehot = (gnt_o & (gnt_o - 1'b1)) == '0;
  assign p_to_req = (gnt_o & ~req_i) == '0;
  assign p_valid  = (valid_o == (req_i != '0)) && (valid_o == (gnt_o != '0));
  assign p_idx    = !valid_o || gnt_o[gnt_idx_o];

`ifdef FORMAL
  always_comb begin
    assert (p_onehot);
    assert (p_to_req);
    assert (p_valid);
    assert (p_idx);
    assert (p_oldest);
  end
`else
  always_comb begin
    a_onehot :
    assert final (p_onehot)
    else $error("elm_age_arb_props: grant not one-hot");
    a_to_req :
    assert final (p_to_req)
    else $error("elm_age_arb_props: grant without request");
    a_valid :
    assert final (p_valid)
    else $error("elm_age_arb_props: valid_o, requests and grant disagree");
    a_idx :
    assert final (p_idx)
    else $error("elm_age_arb_props: gnt_idx_o is not the granted index");
    a_oldest :
    assert final (p_oldest)
    else $error("elm_age_arb_props: a requester older than the granted one");
  end
`endif

endmodule
