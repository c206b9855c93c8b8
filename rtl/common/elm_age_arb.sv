// elm_age_arb: combinational oldest-first arbiter over N requesters.
// Ages are ROB-style indices whose top bit is a wrap bit; a is older than b when
//   function automatic logic elm_age_older(input logic [AgeW-1:0] a, input logic [AgeW-1:0] b);
//     return (a[AgeW-1] == b[AgeW-1]) ? (a[AgeW-2:0] < b[AgeW-2:0])
//                                     : (a[AgeW-2:0] > b[AgeW-2:0]);
//   endfunction
// The order is total only while all live ages lie within 2**(AgeW-1) of each other, as in a
// ROB of 2**(AgeW-1) entries. Balanced binary compare tree of $clog2(N) levels: each node
// keeps the older valid child; equal ages keep the lower index, so the grant is the
// lowest-indexed among the oldest requests.
// Latency: combinational, one AgeW-bit compare and a 2:1 mux per tree level.
// Handshake: none; valid_o is |req_i.
module elm_age_arb #(
    parameter int unsigned N = 4,
    parameter int unsigned AgeW = 8,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    // Requests
    input  logic [N-1:0]           req_i,      // request vector
    input  logic [N-1:0][AgeW-1:0] age_i,      // age of each request (wrap bit on top)
    // Grant
    output logic [N-1:0]           gnt_o,      // one-hot grant of the oldest request
    output logic [IdxW-1:0]        gnt_idx_o,  // index of the granted request
    output logic                   valid_o     // any request
);

  localparam int unsigned Levels = (N > 1) ? $clog2(N) : 0;
  localparam int unsigned NPad = 1 << Levels;

  if (N < 1) begin : gen_chk_n
    $fatal(1, "elm_age_arb: N must be at least 1");
  end
  if (AgeW < 2) begin : gen_chk_agew
    $fatal(1, "elm_age_arb: AgeW must be at least 2 (wrap bit plus index)");
  end

  // a is strictly older than b
  function automatic logic age_older(input logic [AgeW-1:0] a, input logic [AgeW-1:0] b);
    return (a[AgeW-1] == b[AgeW-1]) ? (a[AgeW-2:0] < b[AgeW-2:0]) : (a[AgeW-2:0] > b[AgeW-2:0]);
  endfunction

  for (genvar l = 0; l <= Levels; l++) begin : gen_lvl
    localparam int unsigned Nodes = NPad >> l;
    logic            valid [Nodes];
    logic [AgeW-1:0] age   [Nodes];
    logic [IdxW-1:0] idx   [Nodes];

    if (l == 0) begin : gen_leaf
      for (genvar j = 0; j < Nodes; j++) begin : gen_node
        if (j < N) begin : gen_req
          assign valid[j] = req_i[j];
          assign age[j]   = age_i[j];
          assign idx[j]   = IdxW'(j);
        end else begin : gen_pad
          assign valid[j] = 1'b0;
          assign age[j]   = '0;
          assign idx[j]   = '0;
        end
      end
    end else begin : gen_inner
      for (genvar j = 0; j < Nodes; j++) begin : gen_node
        logic sel_hi;
        // The higher-indexed child wins only when strictly older (ties keep the lower index).
        assign sel_hi = gen_lvl[l-1].valid[2*j+1] &&
            (!gen_lvl[l-1].valid[2*j] ||
             age_older(gen_lvl[l-1].age[2*j+1], gen_lvl[l-1].age[2*j]));
        assign valid[j] = gen_lvl[l-1].valid[2*j] || gen_lvl[l-1].valid[2*j+1];
        assign age[j]   = sel_hi ? gen_lvl[l-1].age[2*j+1] : gen_lvl[l-1].age[2*j];
        assign idx[j]   = sel_hi ? gen_lvl[l-1].idx[2*j+1] : gen_lvl[l-1].idx[2*j];
      end
    end
  end

  // The age of the winner is not an output.
  logic unused_root_age;

  assign unused_root_age = ^gen_lvl[Levels].age[0];
  assign valid_o   = gen_lvl[Levels].valid[0];
  assign gnt_idx_o = gen_lvl[Levels].idx[0];

  always_comb begin
    gnt_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      gnt_o[i] = valid_o && (gnt_idx_o == IdxW'(i));
    end
  end

`ifndef SYNTHESIS
  // Combinational cell without a clock: deferred immediate checks.
  always_comb begin
    a_gnt_onehot :
    assert final ($onehot0(gnt_o))
    else $error("elm_age_arb: grant not one-hot");
    a_gnt_to_req :
    assert final ((gnt_o & ~req_i) == '0)
    else $error("elm_age_arb: grant without request");
  end
`endif

endmodule
