// elm_age_arb_fv: SymbiYosys harness of elm_age_arb with elm_age_arb_props; every input is
// free (the window condition is part of the property, not an assumption).
module elm_age_arb_fv #(
    parameter int unsigned N = 4,
    parameter int unsigned AgeW = 3,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input logic [N-1:0]           req_i,
    input logic [N-1:0][AgeW-1:0] age_i
);

  logic [   N-1:0] gnt;
  logic [IdxW-1:0] gnt_idx;
  logic            valid;

  elm_age_arb #(
      .N   (N),
      .AgeW(AgeW)
  ) u_dut (
      .req_i    (req_i),
      .age_i    (age_i),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .valid_o  (valid)
  );

  elm_age_arb_props #(
      .N   (N),
      .AgeW(AgeW)
  ) u_props (
      .req_i    (req_i),
      .age_i    (age_i),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .valid_o  (valid)
  );

endmodule
